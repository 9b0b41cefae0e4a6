#!/usr/bin/env bash
# Draw one-line RTL faults into dv/mutants/table.tsv
set -euo pipefail

# Usage: dv/mutants/draw.sh [rows per kind] [iq | lsu | fe]
# Rows already in the table stay as they are. New rows are added for lines
# the table does not hold yet, until each kind (control, data) has the count
# among the rows of the block (Randers-IQ, the load-store unit, or the fetch
# front end with the RAM wrapper).
per_kind=${1:-15}
block=${2:-iq}
export LC_ALL=C
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
removed=$root/dv/mutants/removed.tsv
cd "$root"

# fixed random stream, so a draw can be repeated
random_source() {
  openssl enc -aes-256-ctr -pass pass:randers-iq-mutants -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# test that must catch a fault in each unit (build:test:seed or unit:name)
test_for() {
  case $1 in
    rtl/lsu/*) echo "lsu:random:1" ;;
    rtl/fe/rq_fe_tage*.v) echo "unit:fe_tage" ;;
    rtl/fe/rq_fe_btb.v) echo "unit:fe_btb" ;;
    rtl/ram/*) echo "unit:ram" ;;
    rtl/fe/*) echo "fe:random:1" ;;
    rtl/rq_fl*.v) echo "unit:fl" ;;
    rtl/rq_iq*.v | rtl/rq_sel*.v) echo "unit:iqsel" ;;
    *) echo "full:random:1" ;;
  esac
}

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of rtl/ under build/mutants and never to the product."
    printf '# id\tfile\tline\told\tnew\ttest\tci\tkind\toperator\n'
  } >"$table"
fi

if [ "$block" = lsu ]; then
  files=$(ls rtl/lsu/rq_lsu_*.v)
  in_block='$2 ~ /^rtl\/lsu\//'
elif [ "$block" = fe ]; then
  files=$(ls rtl/fe/rq_fe_*.v rtl/ram/rq_ram_*.v)
  in_block='$2 ~ /^rtl\/(fe|ram)\//'
else
  files=$(ls rtl/rq_*.v | grep -v '^rtl/rq_top\.v$')
  in_block='$2 !~ /^rtl\/(lsu|fe|ram)\//'
fi

# Each logic line gets the kind of what it assigns and one fault from the
# operator list, picked by line number among those that fit the line.
fault_rules='
function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}

function swap_first(text, from, to,   at) {
  at = index(text, from)
  return substr(text, 1, at - 1) to substr(text, at + length(from))
}

function first_of(text, a, b,   at_a, at_b) {
  at_a = index(text, a)
  at_b = index(text, b)
  if (at_a == 0) return b
  if (at_b == 0) return a
  return at_a <= at_b ? a : b
}

function flip_constant(text,   literal, base, digits, last, value, flipped) {
  match(text, /[0-9]+\047[bdh][0-9a-fA-F_]+/)
  literal = substr(text, RSTART, RLENGTH)
  base = substr(literal, index(literal, "\047") + 1, 1)
  digits = substr(literal, 1, length(literal) - 1)
  last = substr(literal, length(literal), 1)
  if (base == "b") flipped = digits (last == "0" ? "1" : "0")
  else if (base == "h") flipped = digits substr("1032547698badcfe", index("0123456789abcdef", tolower(last)), 1)
  else {
    value = substr(literal, index(literal, "\047") + 2) + 0
    flipped = substr(literal, 1, index(literal, "\047") + 1) (value % 2 ? value - 1 : value + 1)
  }
  return substr(text, 1, RSTART - 1) flipped substr(text, RSTART + RLENGTH)
}

function closes(text,   at, depth, i, c) {
  at = index(text, "if (")
  if (at == 0) return 1
  depth = 0
  for (i = at + 3; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "(") depth++
    if (c == ")" && --depth == 0) return 1
  }
  return 0
}

# A name past its unit prefix is control when any word is a qualifier (valid,
# kill), or when its last word before a stage suffix is wr, hit or pick, so
# that wr_port and hit_vec stay data.
function is_control(target,   words, n, i) {
  sub(/^assign /, "", target)
  sub(/[[ \t].*$/, "", target)
  sub(/^rq_[a-z0-9]+_/, "", target)
  n = split(target, words, "_")
  for (i = 1; i <= n; i++)
    if (words[i] ~ /^(valid|vld|en|we|enable|kill|killed|grant|gnt|sel|select|take|issued|ready|rdy|stall|live|alive|busy|req|block|blocked|hold|clear|cancel|confirm|flush|writes|done|full|stuck|placed|older)$/)
      return 1
  while (n > 1 && words[n] ~ /^(q|d|next|now|ds)$/) n--
  return words[n] ~ /^(wr|hit|pick)$/
}

function invert_condition(text,   at, depth, i, c, head, cond) {
  at = index(text, "if (")
  if (at > 0) {
    depth = 0
    for (i = at + 3; i <= length(text); i++) {
      c = substr(text, i, 1)
      if (c == "(") depth++
      if (c == ")" && --depth == 0) break
    }
    cond = substr(text, at + 4, i - at - 4)
    return substr(text, 1, at + 3) "!(" cond ")" substr(text, i)
  }
  at = index(text, " ? ")
  head = substr(text, 1, at - 1)
  match(head, /(<=|[^<>!=]=) /)
  return substr(head, 1, RSTART + RLENGTH - 1) "!(" substr(head, RSTART + RLENGTH) ")" substr(text, at)
}

FNR == 1 { in_comment = 0 }

{
  text = trim($0)
  if (in_comment) {
    if (index(text, "*/")) in_comment = 0
    next
  }
  if (substr(text, 1, 2) == "/*") {
    if (!index(text, "*/")) in_comment = 1
    next
  }
  code = text
  if (index(code, "//")) code = trim(substr(code, 1, index(code, "//") - 1))
  comment = substr(text, length(code) + 1)
  if (code == "") next
  if (code ~ /^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|endfunction|generate|endgenerate|always|initial|for|case|casez|endcase|begin|assert|`)([^a-zA-Z0-9_]|$)/) next

  statement = code
  sub(/^end /, "", statement)
  sub(/^else /, "", statement)
  if (statement ~ /^if \(!rst_n\)/) next
  # A labelled generate branch is chosen by parameters at elaboration, so it
  # holds no logic of its own to fault.
  if (statement ~ /^if \(/ && code ~ /begin *: *[a-zA-Z_]/) next
  if (statement ~ /^if \(/) kind = "control"
  else if (match(code, /(<=|[^<>!=]=) /)) kind = is_control(substr(code, 1, RSTART)) ? "control" : "data"
  else next

  count = 0
  if (index(code, "==") && !index(code, "===")) { count++; name[count] = "eq-to-ne"; result[count] = swap_first(code, "==", "!=") }
  if (index(code, "&")) { from = first_of(code, "&&", "&"); count++; name[count] = "and-to-or"; result[count] = swap_first(code, from, from == "&&" ? "||" : "|") }
  if (index(code, "|")) { from = first_of(code, "||", "|"); count++; name[count] = "or-to-and"; result[count] = swap_first(code, from, from == "||" ? "&&" : "&") }
  if (index(code, "~")) { count++; name[count] = "drop-not"; result[count] = swap_first(code, "~", "") }
  if (match(code, /\+ ([0-9]+\047[dhb])?1([^0-9_\047]|$)/)) {
    count++; name[count] = "plus-one-to-zero"
    one = RSTART + index(substr(code, RSTART), "1") - 1
    if (substr(code, RSTART, RLENGTH) ~ /\047/) one = RSTART + RLENGTH - 1 - (substr(code, RSTART + RLENGTH - 1, 1) != "1")
    result[count] = substr(code, 1, one - 1) "0" substr(code, one + 1)
  }
  if (index(code, " < ")) { count++; name[count] = "lt-to-le"; result[count] = swap_first(code, " < ", " <= ") }
  if (match(code, /[0-9]+\047[bdh][0-9a-fA-F_]+/)) { count++; name[count] = "flip-constant"; result[count] = flip_constant(code) }
  if ((statement ~ /^if \(/ && closes(code)) || (statement !~ /^if \(/ && index(code, " ? "))) { count++; name[count] = "invert-condition"; result[count] = invert_condition(code) }
  if (count == 0) next

  pick = FNR % count + 1
  printf "%s\t%s\t%d\t%s\t%s\t%s\n", kind, FILENAME, FNR, name[pick], text, result[pick] comment
}
'

# Candidates are "kind<TAB>file<TAB>line<TAB>operator<TAB>old<TAB>new".
candidates=$(awk "$fault_rules" $files)

# drop lines the table already holds
# Rows that left the table (no build, line gone) are kept in removed.tsv, so
# that their lines are not drawn again and their ids are not reused.
[ -f "$removed" ] || printf '# Rows taken out of table.tsv, with the reason in the last column\n' >"$removed"
taken=$(awk -F'\t' '!/^#/ { print $2 "\t" $3 }' "$table" "$removed")
fresh=$(printf '%s\n' "$candidates" | awk -F'\t' -v taken="$taken" '
  BEGIN { n = split(taken, rows, "\n"); for (i = 1; i <= n; i++) seen[rows[i]] = 1 }
  NF >= 6 && !(($2 "\t" $3) in seen)')

for kind in control data; do
  next_id=$(awk -F'\t' '!/^#/ { sub(/^m/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 1 }' "$table" "$removed")
  have=$(awk -F'\t' -v kind="$kind" "!/^#/ && \$8 == kind && $in_block { n++ } END { print n + 0 }" "$table")
  need=$((per_kind - have))
  [ "$need" -gt 0 ] || continue
  printf '%s\n' "$fresh" | awk -F'\t' -v kind="$kind" '$1 == kind' |
    shuf --random-source=<(random_source) -n "$need" |
    while IFS=$'\t' read -r _ file line operator old new; do
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t0\t%s\t%s\n' "$next_id" "$file" "$line" "$old" "$new" \
        "$(test_for "$file")" "$kind" "$operator" >>"$table"
      next_id=$((next_id + 1))
    done
done

echo "$(grep -vc '^#' "$table") rows in $table"
