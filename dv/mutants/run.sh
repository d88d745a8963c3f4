#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs its test.
# A mutant is killed when the test fails, including by its cycle watchdog.
# A mutant that does not build counts as neither killed nor survived.
# A survivor with a proof in equiv/ counts as equivalent only when the proof
# passes within EQUIV_TIMEOUT seconds. --prove ID runs one row's proof alone.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
proofs=$root/dv/mutants/equiv
# Survivors listed here are known issues in the README: reported, not failing.
open_list=$root/dv/mutants/open.tsv
work=$root/${BUILD:-build}/mutants

# The proof reads the tree as gold/ and the mutated copy as gate/.
prove() {
  local id=$1 copy=$2 dir=$2/equiv status=1
  [ -f "$proofs/$id.eqy" ] || [ -f "$proofs/$id.ys" ] || return 1
  mkdir -p "$dir"
  ln -sfn "$root" "$dir/gold"
  ln -sfn "$copy" "$dir/gate"
  if [ -f "$proofs/$id.eqy" ]; then
    (cd "$dir" && timeout "${EQUIV_TIMEOUT:-1800}" eqy -f -j 1 -d "$id" "$proofs/$id.eqy") \
      >"$copy/equiv.log" 2>&1 && grep -q "DONE (PASS" "$copy/equiv.log" && status=0
  else
    (cd "$dir" && timeout "${EQUIV_TIMEOUT:-1800}" yosys -q -l "$copy/equiv.log" "$proofs/$id.ys") \
      >/dev/null 2>&1 && status=0
  fi
  return $status
}

run_one() {
  local id=$1 unit class file line old new test
  IFS=$'\t' read -r id unit class file line old new test < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  local copy=$work/$id result
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | tar xf - -C "$copy"
  # Lines move as the file is edited, so the row's text is looked up near its
  # recorded line number.
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    line=$(OLD="$old" awk -v n="$line" '$0 == ENVIRON["OLD"] {
        d = FNR - n; if (d < 0) d = -d
        if (best == "" || d < bestd) { best = FNR; bestd = d } }
      END { print best }' "$copy/$file")
  fi
  if [ -z "$line" ]; then
    result=line-gone
  else
    NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
      "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
    # The mutants already run side by side, so each build uses one job.
    if [ "${PROVE_ONLY:-0}" = 1 ]; then
      if prove "$id" "$copy"; then result=equivalent; else result=unproved; fi
    elif ! make -C "$copy" --no-print-directory BUILD=build JOBS=1 "build/unit/$test/Vtb" \
      >"$copy/build.log" 2>&1; then
      result=no-build
    elif make -C "$copy" --no-print-directory BUILD=build "unit-$test" SEED="${SEED:-3}" \
      >"$copy/run.log" 2>&1; then
      # A listed row keeps its listing, so a proof of an open row runs only
      # with --prove.
      if [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
        result=waived
      elif [ -f "$open_list" ] && cut -f1 "$open_list" | grep -qx "$id"; then
        result=open
      elif prove "$id" "$copy"; then
        result=equivalent
      else
        result=SURVIVED
      fi
    else
      result=killed
    fi
  fi
  printf '%s\t%s\t%s\t%s:%s\n' "$id" "$result" "$class" "$file" "$line" >"$work/$id.result"
  rm -rf "$copy/build"
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

if [ "${1:-}" = --prove ]; then
  mkdir -p "$work"
  PROVE_ONLY=1 run_one "$2"
  cat "$work/$2.result"
  grep -q equivalent "$work/$2.result"
  exit
fi

filter=${1:-}
mkdir -p "$work"
rm -f "$work"/*.result
ids=$(awk -F'\t' -v f=" $filter " 'NR > 1 && (f == "  " || index(f, " " $1 " ") || index(f, " " $2 " ")) { print $1 }' "$table")
printf '%s\n' $ids | xargs -P "${JOBS:-$(nproc)}" -I{} "$0" --one {}

killed=0 survived=0 equivalent=0 waived=0 unbuilt=0 open=0
for id in $ids; do
  result_line=$(cat "$work/$id.result" 2>/dev/null || printf '%s\tmissing\n' "$id")
  echo "$result_line"
  case $(cut -f2 <<<"$result_line") in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    open) open=$((open + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    *) unbuilt=$((unbuilt + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $equivalent proved equivalent, $waived waived, $open open (known issues), $unbuilt not built or line gone"
[ "$survived" = 0 ] && [ "$unbuilt" = 0 ]
