#!/usr/bin/env bash
# Usage: draw.sh PASSPHRASE
# Draws 15 control and 15 datapath lines of the committed RTL, each with the
# first operator of the fixed list that applies to it. The passphrase seeds shuf.
# With a table in place it only adds rows, on lines not yet in it, until each
# kind holds 15 again, numbering them after the highest id.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
per_kind=15
seed=${1:?usage: draw.sh PASSPHRASE}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Lines come from HEAD, the tree that run.sh mutates, not from the working tree.
mkdir -p "$work/tree"
git archive --format=tar HEAD rtl | tar -xf - -C "$work/tree"

# candidate lines: RTL bodies, without the package, the interfaces and the checkers
(cd "$work/tree" && find rtl -name '*.sv' ! -path 'rtl/assert/*' ! -name 'gxa_pkg.sv' ! -name '*_if.sv' | sort |
  while read -r file; do
    awk -v f="$file" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(module|input|output|inout|localparam|parameter|import|typedef|function|endfunction|task|endtask|bind|`)/ { next }
      /(assert|assume|cover) property/ { next }
      /[=?]|if \(|case|&&|\|\|/ { printf "%s\t%d\t%s\n", f, NR, $0 }
    ' "$file"
  done) > "$work/all"

control='state|valid|ready|count|cnt|ptr|head|tail|index|idx|pending|busy|full|empty|done|last|credit|slot|seq|issue|grant|busy|start|flush'
grep -P "\t.*($control)" "$work/all" > "$work/control" || true
grep -vP "\t.*($control)" "$work/all" > "$work/datapath" || true

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null
}

shuf --random-source=<(random_source) "$work/control" > "$work/control.shuf"
shuf --random-source=<(random_source) "$work/datapath" > "$work/datapath.shuf"

python3 - "$work" "$per_kind" "$table" <<'PY'
import os
import re
import sys

work, per_kind, table = sys.argv[1], int(sys.argv[2]), sys.argv[3]

# unit test of each RTL file, by module name
tests = {
    "gxa_csr": "csr", "gxa_irq": "csr", "gxa_ring_ctrl": "csr",
    "gxa_completion": "completion", "gxa_desc_fetch": "desc_fetch",
    "gxa_desc_check": "desc_check", "gxa_write_master": "write_master",
    "gxa_read_port": "read_port", "gxa_query_buf": "query_buf",
    "gxa_dequant": "dequant", "gxa_dequant_unit": "dequant", "gxa_scale_buf": "dequant",
    "gxa_tile_buf": "tile_buf", "gxa_tile_half": "tile_buf",
    "gxa_score_array": "score_array", "gxa_score_fmul": "score_array",
    "gxa_score_fadd": "score_array", "gxa_sum_tree": "sum_tree", "gxa_csa_tree": "sum_tree",
    "gxa_exp2": "exp2", "gxa_softmax": "softmax",
    "gxa_fp32_add": "fp32_arith", "gxa_fp32_mul": "fp32_arith",
    "gxa_value_lane": "value_lane", "gxa_value_acc": "value_acc",
    "gxa_recip": "recip", "gxa_normalizer": "normalizer",
    "gxa_sequencer": "sequencer", "gxa_beat_demux": "beat_demux", "gxa_req_arb": "sequencer",
    "gxa_fifo": "fifo", "gxa_top": "top_shapes",
}

def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"

def test_of(path):
    name = path.rsplit("/", 1)[-1][:-3]
    if name in tests:
        return tests[name]
    if name.startswith("gxa_gather"):
        return "gather"
    return None

def invert_condition(text):
    m = re.search(r"\bif \((.*)\)(\s*begin)?\s*$", text)
    if not m:
        return None
    return text[:m.start(1)] + "!(" + m.group(1) + ")" + text[m.end(1):]

def swap_eq(text):
    for old, new in ((" == ", " != "), (" != ", " == ")):
        if old in text:
            return text.replace(old, new, 1)
    return None

def swap_lt(text):
    # '<=' doubles as the nonblocking assignment, so only '<' is widened
    m = re.search(r"(?<![<=]) < (?!=)", text)
    if not m:
        return None
    return text[:m.start()] + " <= " + text[m.end():]

def swap_plus(text):
    for old, new in ((" + ", " - "), (" - ", " + ")):
        if old in text:
            return text.replace(old, new, 1)
    return None

def swap_and_or(text):
    for old, new in ((" && ", " || "), (" || ", " && "), (" & ", " | "), (" | ", " & ")):
        if old in text:
            return text.replace(old, new, 1)
    return None

def constant_off_by_one(text):
    m = re.search(r"1'b([01])", text)
    if m:
        return text[:m.start()] + "1'b" + str(1 - int(m.group(1))) + text[m.end():]
    m = re.search(r"(\d+)'d(\d+)", text)
    if m:
        return text[:m.start()] + "%s'd%d" % (m.group(1), int(m.group(2)) + 1) + text[m.end():]
    m = re.search(r"(?<![\w'\[])(\d+)(?![\w'])", text)
    if m and not re.search(r"\[[^\]]*$", text[:m.start()]):
        return text[:m.start()] + str(int(m.group(1)) + 1) + text[m.end():]
    return None

def drop_term(text):
    m = re.search(r" (&&|\|\||&|\||\+) (!?[\w.]+(\[[^\]]*\])?)", text)
    if not m:
        return None
    return text[:m.start()] + text[m.end():]

def stuck_handshake(text):
    m = re.search(r"^(\s*(assign\s+)?\w*(valid|ready)\w*\s*)=\s*[^;]+;", text)
    if not m or "<=" in text:
        return None
    return m.group(1) + "= 1'b" + ("0" if "valid" in m.group(0) else "1") + ";" + text[m.end():]

operators = [
    ("invert condition", invert_condition),
    ("swap == and !=", swap_eq),
    ("swap < and <=", swap_lt),
    ("swap + and -", swap_plus),
    ("swap & and |", swap_and_or),
    ("constant off by one", constant_off_by_one),
    ("drop a term", drop_term),
    ("stuck handshake", stuck_handshake),
]

# rows already drawn stay as they are
header = "# Deliberate test faults, each applied only to a copy of the tree by run.sh.\n"
kept = []
if os.path.exists(table):
    with open(table) as old:
        kept = [line.rstrip("\n").split("\t") for line in old
                if not line.startswith("#") and not line.startswith("id\t") and line.strip()]
drawn = {(row[3], row[6]) for row in kept}
next_id = max((int(row[0][1:]) for row in kept), default=0) + 1

rows = []
for kind in ("control", "datapath"):
    taken = sum(1 for row in kept if row[1] == kind)
    with open(f"{work}/{kind}.shuf") as lines:
        for number, line in enumerate(lines):
            if taken >= per_kind:
                break
            path, lineno, text = line.rstrip("\n").split("\t", 2)
            test = test_of(path)
            if test is None or (path, text) in drawn:
                continue
            # rotate the operator list so one operator does not take every line
            start = number % len(operators)
            for name, op in operators[start:] + operators[:start]:
                new = op(text)
                if new is not None and new != text:
                    rows.append((kind, unit_of(path), path, lineno, text, new, name, test))
                    taken += 1
                    break

with open(table, "w") as out:
    out.write(header)
    out.write("id\tkind\tunit\tfile\tline\toperator\told\tnew\ttest\n")
    for row in kept:
        out.write("\t".join(row) + "\n")
    for i, (kind, unit, path, lineno, old, new, name, test) in enumerate(rows, next_id):
        out.write(f"m{i:02d}\t{kind}\t{unit}\t{path}\t{lineno}\t{name}\t{old}\t{new}\t{test}\n")
print(f"{len(rows)} rows added to {table}, {len(kept) + len(rows)} in all")
PY
