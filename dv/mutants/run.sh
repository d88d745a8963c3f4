#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to a copy of the tree and runs its test.
# A mutant is killed when the test fails, including by its cycle watchdog.
# A mutant that does not build counts as neither killed nor survived.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/${BUILD:-build}/mutants
filter=${1:-}
mkdir -p "$work"
killed=0
survived=0
unbuilt=0
waived=0
report=$work/report.tsv
printf 'id\tresult\n' >"$report"

while IFS=$'\t' read -r id unit class file line old new test; do
  [ "$id" = id ] && continue
  [ -z "$filter" ] || [[ " $filter " == *" $id "* ]] || [[ " $filter " == *" $unit "* ]] || continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - --exclude=./build --exclude=./.git .) | tar xf - -C "$copy"
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$current" != "$old" ]; then
    echo "$id: line $file:$line has changed, row must be redrawn" >&2
    printf '%s\tline-gone\n' "$id" >>"$report"
    unbuilt=$((unbuilt + 1))
    continue
  fi
  NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
  if ! make -C "$copy" --no-print-directory "build/unit/$test/Vtb" >"$copy/build.log" 2>&1; then
    result=no-build
    unbuilt=$((unbuilt + 1))
  elif make -C "$copy" --no-print-directory "unit-$test" SEED="${SEED:-3}" >"$copy/run.log" 2>&1; then
    if [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
      result=waived
      waived=$((waived + 1))
    else
      result=SURVIVED
      survived=$((survived + 1))
    fi
  else
    result=killed
    killed=$((killed + 1))
  fi
  printf '%s\t%s\n' "$id" "$result" >>"$report"
  printf '%-4s %-10s %-8s %s:%s\n' "$id" "$result" "$class" "$file" "$line"
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $unbuilt not built"
[ "$survived" = 0 ] && [ "$unbuilt" = 0 ]
