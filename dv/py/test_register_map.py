#!/usr/bin/env python3

import argparse
import os
import sys

import regmap


def main():
    parser = argparse.ArgumentParser(description="Registers note, pra_regs.h, the RTL and the harness table agree.")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default="build")
    parser.parse_args()

    problems = []
    registers, extra, macros, rtl = regmap.load(problems)
    fields = sum(len(register.fields) for register in registers)
    print(f"registers note: {len(registers)} registers, {fields} fields, {len(extra['causes'])} cause codes")
    print(f"pra_regs.h: {len(macros)} macros")
    if rtl:
        print(f"RTL: {len(rtl['registers'])} registers, {len(rtl['status'])} status bits, {len(rtl['causes'])} cause "
              f"codes, {len(rtl['staged'])} job fields, {len(rtl['desc_words'])} descriptor words, "
              f"{len(rtl['status_word'])} status word fields")
        skipped = sorted(name for name, register in rtl["registers"].items() if register["reset"] is None)
        print(f"reset value not compared for {', '.join(skipped)}: no storage, a read makes a push")

    # The top-level register tests read the table, so it must follow the note
    table = os.path.relpath(regmap.TABLE, regmap.REPO)
    if not os.path.exists(regmap.TABLE):
        problems.append(f"{table} is missing")
    elif open(regmap.TABLE).read() != regmap.table_text(registers, extra):
        problems.append(f"{table} differs from the registers note, run dv/py/regmap.py --write")

    for problem in problems:
        print(f"FAIL: {problem}")
    print("test_register_map: " + ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
