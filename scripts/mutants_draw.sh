#!/usr/bin/env bash
# Draw one-line RTL faults and append them to the mutant table
set -euo pipefail

usage() {
  cat >&2 <<'END'
usage: mutants_draw.sh [-n COUNT] [-t UNIT=TEST]... [-o TABLE] [-s COMMIT] RTL_FILE...
  Draws COUNT lines (default 6) with shuf across the files, about half of
  them in control logic, and appends one fault per line to TABLE
  (default dv/mutants.tsv). The unit of a file is the word after sur_ in
  its name, and -t names the test that must catch the faults of a unit.
  With -s only the lines added or changed since COMMIT are drawn from, so
  that a feature's new logic gets rows of its own. New rows are in the ci
  tier.
END
  exit 2
}

count=6
table=dv/mutants.tsv
since=""
declare -A unit_test=()
while getopts "n:t:o:s:h" option; do
  case "$option" in
    n) count=$OPTARG ;;
    t) unit_test[${OPTARG%%=*}]=${OPTARG#*=} ;;
    o) table=$OPTARG ;;
    s) since=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || usage
for file in "$@"; do
  [ -f "$file" ] || { echo "mutants_draw: no file $file" >&2; exit 1; }
done

if [ ! -s "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is a one-line fault that the named test must catch,"
    echo "# run at the smallest size that catches it. Rows of tier ci run in make mutants and"
    echo "# those of tier regress only in make mutants-all. They are applied to a copy of the RTL,"
    echo "# never to the product. A row leaves only if it does not build or its line is gone, and"
    echo "# a waiver needs its reason in the last column."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\ttier\twaiver\n'
  } > "$table"
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Fault operators: name, text found, text put in its place
{
  printf '%s\t%s\t%s\n' control:eq ' == ' ' != '
  printf '%s\t%s\t%s\n' control:ne ' != ' ' == '
  printf '%s\t%s\t%s\n' control:and ' && ' ' || '
  printf '%s\t%s\t%s\n' control:or ' || ' ' && '
  printf '%s\t%s\t%s\n' control:lt ' < ' ' <= '
  printf '%s\t%s\t%s\n' control:gt ' > ' ' >= '
  printf '%s\t%s\t%s\n' control:ge ' >= ' ' > '
  printf '%s\t%s\t%s\n' control:one "1'b1" "1'b0"
  printf '%s\t%s\t%s\n' control:zero "1'b0" "1'b1"
  printf '%s\t%s\t%s\n' control:negate_if 'if (' 'if (!('
  printf '%s\t%s\t%s\n' data:add ' + ' ' - '
  printf '%s\t%s\t%s\n' data:sub ' - ' ' + '
  printf '%s\t%s\t%s\n' data:bit_and ' & ' ' | '
  printf '%s\t%s\t%s\n' data:bit_or ' | ' ' & '
  printf '%s\t%s\t%s\n' data:xor ' ^ ' ' | '
  printf '%s\t%s\t%s\n' data:shift_left ' << ' ' >> '
  printf '%s\t%s\t%s\n' data:shift_right ' >> ' ' << '
  printf '%s\t%s\t%s\n' data:invert '~' ''
} > "$work/operators"

# Shared awk functions: the code part of a line and a fault applied to it
cat > "$work/faults.awk" <<'END'
function load_operators(path,    line, field) {
  while ((getline line < path) > 0) {
    split(line, field, "\t")
    operator_count++
    names[operator_count] = field[1]
    from[field[1]] = field[2]
    to[field[1]] = field[3]
  }
  close(path)
}
function condition_end(code, start,    i, c, level) {
  level = 0
  for (i = start; i <= length(code); i++) {
    c = substr(code, i, 1)
    if (c == "(") level++
    if (c == ")" && --level == 0) return i
  }
  return 0
}
function if_start(code) {
  if (!match(code, /(^|[^a-z_0-9])if \(/)) return 0
  return RSTART + RLENGTH - 1
}
# the line with the fault, or "" where the operator does not apply
function apply(code, name,    start, stop, position) {
  if (name == "control:negate_if") {
    start = if_start(code)
    if (!start) return ""
    stop = condition_end(code, start)
    if (!stop) return ""
    return substr(code, 1, start) "!(" substr(code, start + 1, stop - start - 1) ")" substr(code, stop)
  }
  position = index(code, from[name])
  if (!position) return ""
  # 1'b0 and 1'b1 only as whole literals
  if (name ~ /one|zero/ && substr(code, position - 1, 1) ~ /[0-9]/) return ""
  return substr(code, 1, position - 1) to[name] substr(code, position + length(from[name]))
}
END

# Candidate lines
# Each row is file, line, the operators that apply and the line itself.
# Simulation-only code, declarations, strings and comments are passed over.
cat > "$work/candidates.awk" <<'END'
BEGIN { load_operators(operators); depth = 0; sim_only = 0; in_comment = 0 }
{
  text = $0
  sub(/^[ ]+/, "", text)
  sub(/[ ]+$/, "", text)

  if (in_comment) { if (index(text, "*/")) in_comment = 0; next }
  if (index(text, "/*") == 1) { if (!index(text, "*/")) in_comment = 1; next }

  # `ifndef SYNTHESIS and the `else of `ifdef SYNTHESIS hold simulation code
  if (text ~ /^`(ifdef|ifndef)[ ]/) {
    depth++
    kind[depth] = text ~ /^`ifndef[ ]+SYNTHESIS/ ? "ifndef" : text ~ /^`ifdef[ ]+SYNTHESIS/ ? "ifdef" : ""
    skip[depth] = kind[depth] == "ifndef"
    sim_only += skip[depth]
    next
  }
  if (text ~ /^`else/ && depth > 0) {
    sim_only -= skip[depth]
    skip[depth] = kind[depth] == "ifdef"
    sim_only += skip[depth]
    next
  }
  if (text ~ /^`endif/ && depth > 0) { sim_only -= skip[depth]; depth--; next }
  if (sim_only > 0 || text == "" || text ~ /^`/) next

  if (index($0, "\t") || index(text, "\"") || index(text, "$")) next
  if (text ~ /^(\/\/|for|input|output|inout|parameter|localparam|genvar|integer|module|endmodule|function|endfunction|task|endtask|initial|generate|endgenerate)([^a-z_0-9]|$)/) next
  if (text ~ /^(wire|reg)([^a-z_0-9]|$)/ && !index(text, " = ")) next

  code = text
  position = index(code, "//")
  if (position) code = substr(code, 1, position - 1)
  list = ""
  for (i = 1; i <= operator_count; i++)
    if (apply(code, names[i]) != "") list = list "," names[i]
  if (list != "") printf "%s\t%d\t%s\t%s\n", file, FNR, substr(list, 2), text
}
END
for file in "$@"; do
  awk -v file="$file" -v operators="$work/operators" -f "$work/faults.awk" -f "$work/candidates.awk" \
    "$file" >> "$work/candidates"
done

# Lines changed since a commit, as file and line
if [ -n "$since" ]; then
  for file in "$@"; do
    git diff -U0 "$since" -- "$file" | sed -n 's/^@@ -[0-9,]* +\([0-9]*\),*\([0-9]*\) @@.*/\1 \2/p' |
      while read -r start length; do
        for ((line = start; line < start + ${length:-1}; line++)); do printf '%s\t%d\n' "$file" "$line"; done
      done
  done > "$work/changed"
  awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($1 "\t" $2) in keep' "$work/changed" "$work/candidates" \
    > "$work/kept"
  mv "$work/kept" "$work/candidates"
fi
[ -s "$work/candidates" ] || { echo "mutants_draw: no candidate lines in $*" >&2; exit 1; }

# Draw the lines
# A category that runs short is made up from the other.
shuf "$work/candidates" > "$work/shuffled"
want_control=$(( (count + 1) / 2 ))
want_data=$(( count - want_control ))
: > "$work/picked"
: > "$work/rest"
while IFS=$'\t' read -r file line operators text; do
  control_ops=$(tr ',' '\n' <<< "$operators" | grep '^control:' || true)
  data_ops=$(tr ',' '\n' <<< "$operators" | grep '^data:' || true)
  if [ -n "$control_ops" ] && [ "$want_control" -gt 0 ]; then
    choice=$(shuf -n 1 <<< "$control_ops")
    want_control=$((want_control - 1))
  elif [ -n "$data_ops" ] && [ "$want_data" -gt 0 ]; then
    choice=$(shuf -n 1 <<< "$data_ops")
    want_data=$((want_data - 1))
  else
    printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$operators" "$text" >> "$work/rest"
    continue
  fi
  printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$choice" "$text" >> "$work/picked"
done < "$work/shuffled"
short=$((want_control + want_data))
head -n "$short" "$work/rest" | while IFS=$'\t' read -r file line operators text; do
  printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$(tr ',' '\n' <<< "$operators" | shuf -n 1)" "$text"
done >> "$work/picked"

# Append the rows
cat > "$work/apply.awk" <<'END'
BEGIN {
  load_operators(operators)
  code = text
  comment = ""
  position = index(code, "//")
  if (position) { comment = substr(code, position); code = substr(code, 1, position - 1) }
  print apply(code, name) comment
}
END
last_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
next_id=$((last_id + 1))
while IFS=$'\t' read -r file line choice text; do
  new_text=$(awk -v text="$text" -v name="$choice" -v operators="$work/operators" \
    -f "$work/faults.awk" -f "$work/apply.awk")
  base=$(basename "$file" .v)
  unit=${base#sur_}
  unit=${unit%%_*}
  id=$(printf 'M%03d' "$next_id")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\tci\t\n' "$id" "$unit" "$file" "$line" "$text" "$new_text" \
    "${unit_test[$unit]:--}" >> "$table"
  echo "$id  $file:$line  ${choice#*:}"
  next_id=$((next_id + 1))
done < "$work/picked"
