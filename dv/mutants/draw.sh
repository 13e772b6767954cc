#!/usr/bin/env bash
# Usage: draw.sh [-n COUNT] [-s REV] PASSPHRASE [PATH...]
set -euo pipefail
export LC_ALL=C

usage="usage: draw.sh [-n COUNT] [-s REV] PASSPHRASE [PATH...]"
count=
since=
while getopts n:s: option; do
  case $option in
    n) count=$OPTARG ;;
    s) since=$OPTARG ;;
    *) echo "$usage" >&2; exit 1 ;;
  esac
done
shift $((OPTIND - 1))
seed=${1:?$usage}
shift
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv

# rows to add to each kind
if [ -n "$count" ]; then
  [ $((count % 2)) -eq 0 ] || { echo "COUNT must be even, half of it control" >&2; exit 1; }
  control=$((count / 2))
  datapath=$((count / 2))
else
  control=$((15 - $(cut -f2 "$table" | grep -cx control)))
  datapath=$((15 - $(cut -f2 "$table" | grep -cx datapath)))
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
git archive --format=tar HEAD rtl | tar -xf - -C "$work"

# The package functions hold the pass shape, so a draw over changed lines
# takes the package too, with the descriptor check's test.
package=(! -name gxa_pkg.sv)
[ -z "$since" ] || package=()

# CANDIDATE LINES
# Lines whose text occurs more than once in their file are left out, so the
# runner can always find a row's line by its text.
(cd "$work" && find "${@:-rtl}" -name '*.sv' ! -path 'rtl/assert/*' "${package[@]}" ! -name '*_if.sv' | sort |
  while read -r file; do
    awk -v file="$file" '
      { seen[$0]++ }
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(module|input|output|inout|localparam|parameter|import|typedef|function|endfunction|task|endtask|bind|`)/ { next }
      /(assert|assume|cover) property/ { next }
      /[=?]|if \(|case|&&|\|\|/ { line[NR] = $0 }
      END { for (n in line) if (seen[line[n]] == 1) printf "%s\t%d\t%s\n", file, n, line[n] }
    ' "$file"
  done) | sort -t$'\t' -k1,1 -k2,2n > "$work/all"

# CHANGED LINES
if [ -n "$since" ]; then
  git diff -U0 "$since" HEAD -- rtl | awk '
    /^\+\+\+ / { file = substr($2, 3) }
    /^@@ / {
      split(substr($3, 2), range, ",")
      for (n = range[1]; n < range[1] + (2 in range ? range[2] : 1); n++) printf "%s\t%d\n", file, n
    }' > "$work/changed"
  awk -F'\t' 'NR == FNR { changed[$1 FS $2] = 1; next } ($1 FS $2) in changed' "$work/changed" "$work/all" > "$work/all.new"
  mv "$work/all.new" "$work/all"
fi

words='state|valid|ready|count|cnt|ptr|head|tail|index|idx|pending|busy|full|empty|done|last|credit|slot|seq|issue|grant|start|flush'
grep -P "\t.*($words)" "$work/all" > "$work/control" || true
grep -vP "\t.*($words)" "$work/all" > "$work/datapath" || true

# SHUFFLE
random() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }
shuf --random-source=<(random) "$work/control" > "$work/control.shuf"
shuf --random-source=<(random) "$work/datapath" > "$work/datapath.shuf"

# OPERATORS
python3 - "$work" "$table" "$control" "$datapath" << 'PY'
import os
import re
import sys

work, table = sys.argv[1], sys.argv[2]
wanted = {"control": int(sys.argv[3]), "datapath": int(sys.argv[4])}

tests = {
    "gxa_irq": "csr", "gxa_ring_ctrl": "csr", "gxa_scale_buf": "dequant",
    "gxa_tile_half": "tile_buf", "gxa_csa_tree": "sum_tree", "gxa_fp32_add": "fp32_arith",
    "gxa_fp32_mul": "fp32_arith", "gxa_req_arb": "sequencer", "gxa_top": "top_shapes",
    "gxa_pkg": "desc_check",
}

def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"

def test_of(path):
    name = os.path.basename(path)[:-3]
    if name.startswith("gxa_gather"):
        return "gather"
    if name in tests:
        return tests[name]
    return name[4:] if os.path.isdir("dv/unit/" + name[4:]) else None

def swap(pairs):
    def op(text):
        for old, new in pairs:
            if old in text:
                return text.replace(old, new, 1)
    return op

def invert_condition(text):
    m = re.search(r"\bif \((.*)\)(\s*begin)?\s*$", text)
    if m:
        return text[:m.start(1)] + "!(" + m.group(1) + ")" + text[m.end(1):]

def widen_less(text):
    # '<=' is also the nonblocking assignment, so only '<' is widened
    m = re.search(r"(?<![<=]) < (?!=)", text)
    if m:
        return text[:m.start()] + " <= " + text[m.end():]

def off_by_one(text):
    m = re.search(r"1'b([01])", text)
    if m:
        return text[:m.start()] + "1'b" + str(1 - int(m.group(1))) + text[m.end():]
    m = re.search(r"(\d+)'d(\d+)", text)
    if m:
        return text[:m.start()] + "%s'd%d" % (m.group(1), int(m.group(2)) + 1) + text[m.end():]
    m = re.search(r"(?<![\w'\[])(\d+)(?![\w'])", text)
    if m and not re.search(r"\[[^\]]*$", text[:m.start()]):
        return text[:m.start()] + str(int(m.group(1)) + 1) + text[m.end():]

def drop_term(text):
    m = re.search(r" (&&|\|\||&|\||\+) (!?[\w.]+(\[[^\]]*\])?)", text)
    if m:
        return text[:m.start()] + text[m.end():]

def stuck_handshake(text):
    m = re.search(r"^(\s*(assign\s+)?\w*(valid|ready)\w*\s*)=\s*[^;]+;", text)
    if m and "<=" not in text:
        return m.group(1) + "= 1'b" + ("0" if "valid" in m.group(0) else "1") + ";" + text[m.end():]

operators = [
    ("invert condition", invert_condition),
    ("swap == and !=", swap(((" == ", " != "), (" != ", " == ")))),
    ("swap < and <=", widen_less),
    ("swap + and -", swap(((" + ", " - "), (" - ", " + ")))),
    ("swap & and |", swap(((" && ", " || "), (" || ", " && "), (" & ", " | "), (" | ", " & ")))),
    ("constant off by one", off_by_one),
    ("drop a term", drop_term),
    ("stuck handshake", stuck_handshake),
]

rows = [line.rstrip("\n").split("\t") for line in open(table) if re.match(r"m\d+\t", line)]
drawn = {(row[3], row[6]) for row in rows}
number = max(int(row[0][1:]) for row in rows) + 1 if rows else 1

added = []
for kind, count in wanted.items():
    for position, line in enumerate(open(f"{work}/{kind}.shuf")):
        if count <= 0:
            break
        path, lineno, text = line.rstrip("\n").split("\t", 2)
        test = test_of(path)
        if test is None or (path, text) in drawn:
            continue
        # start each line at another operator, so one operator does not take every row
        start = position % len(operators)
        for name, op in operators[start:] + operators[:start]:
            new = op(text)
            if new is not None and new != text:
                added.append(f"m{number:02d}\t{kind}\t{unit_of(path)}\t{path}\t{lineno}\t{name}\t{text}\t{new}\t{test}\n")
                number += 1
                count -= 1
                break
    if count > 0:
        sys.exit(f"{count} {kind} lines short; nothing added")

with open(table, "a") as out:
    out.writelines(added)
print(f"{len(added)} rows added to {table}")
PY
