#!/usr/bin/env bash
# Draws one unit's mutants: COUNT lines picked with shuf from the unit's RTL,
# half from control lines, each with one fault from operators.txt. Appends
# rows to mutants.tsv; rows already there are never redrawn or removed.
# CLASS=control or CLASS=data draws all COUNT lines from that class.
set -eu
unit=$1
count=$2
seed=$3
test=$4
shift 4
files=("$@")
here=$(dirname "$0")
table=$here/mutants.tsv
control_re='valid|ready|state|count|cnt|ptr|full|empty|busy|done|grant|last|start|claim|release|pop|push|_we|we_|enable|sel|mode|retry|fallback|attempt|first|pending|credit|owner'

seeded() { yes "$seed-$1" | head -c 1048576; }

candidates() {
  for file in "${files[@]}"; do
    awk -v f="$file" '
      /ASSERTIONS/ { stop = 1 }
      stop { next }
      /^[[:space:]]*\/\// { next }
      /(assert|\$error|\$fatal|localparam|parameter|import|typedef|module|endmodule|function)/ { next }
      { print f "\t" FNR "\t" $0 }' "$file"
  done
}

apply_operator() {
  local text=$1 pick=$2
  local ops
  mapfile -t ops < <(grep -v '^#' "$here/operators.txt")
  local applicable=()
  for op in "${ops[@]}"; do
    local pattern=${op%%$'\t'*}
    if printf '%s\n' "$text" | grep -Eq -- "$pattern"; then
      applicable+=("$op")
    fi
  done
  [ ${#applicable[@]} -gt 0 ] || return 1
  local chosen
  chosen=$(printf '%s\n' "${applicable[@]}" | shuf -n 1 --random-source=<(seeded "op$pick"))
  local pattern=${chosen%%$'\t'*}
  local replacement=${chosen#*$'\t'}
  # An & in the replacement would stand for the matched text in sed
  replacement=${replacement//&/\\&}
  printf '%s\n' "$text" | sed -E "s/$pattern/$replacement/"
}

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"
last_id=$(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -n 1)
next_id=$((10#${last_id:-0} + 1))
all=$(candidates)
control=$(printf '%s\n' "$all" | awk -F'\t' -v re="$control_re" '$3 ~ re')
data=$(printf '%s\n' "$all" | awk -F'\t' -v re="$control_re" '$3 !~ re')
half=$(((count + 1) / 2))

draw_from() {
  local pool=$1 wanted=$2 tag=$3 taken=0
  while IFS=$'\t' read -r file line text; do
    [ $taken -lt "$wanted" ] || break
    grep -qP "\t$file\t$line\t" "$table" && continue
    # Recorded line numbers go stale as files are edited, so a line is also
    # known by its text.
    FILE="$file" TEXT="$text" awk -F'\t' '$4 == ENVIRON["FILE"] && $6 == ENVIRON["TEXT"] { found = 1 }
      END { exit !found }' "$table" && continue
    local mutated
    mutated=$(apply_operator "$text" "$file:$line") || continue
    [ "$mutated" != "$text" ] || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$tag" "$file" "$line" \
      "$text" "$mutated" "$test" >>"$table"
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done < <(printf '%s\n' "$pool" | shuf --random-source=<(seeded "$tag"))
}

case ${CLASS:-} in
  control) draw_from "$control" "$count" control ;;
  data) draw_from "$data" "$count" data ;;
  *)
    draw_from "$control" "$half" control
    draw_from "$data" $((count - half)) data
    ;;
esac
