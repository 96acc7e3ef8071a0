#!/usr/bin/env bash
# Draw one-line RTL faults for a unit and append them to the mutant table
# Usage: draw.sh [--class control|data] UNIT COUNT SEED
# UNIT is a folder of rtl/, or FOLDER/NAME for the files rtl/FOLDER/gmb_FOLDER_NAME*.sv
# of a block whose units share one folder (vec/buffer).
# MUTANT_ROOT and MUTANT_TABLE point the script at another tree or table.
set -euo pipefail

fault_class=
if [[ ${1:-} == --class ]]; then
  fault_class=${2:-}
  shift 2 || true
  if [[ $fault_class != control && $fault_class != data ]]; then
    echo "draw.sh: --class takes control or data" >&2
    exit 2
  fi
fi
if [[ $# -ne 3 ]]; then
  echo "usage: $0 [--class control|data] UNIT COUNT SEED" >&2
  exit 2
fi
unit=$1
count=$2
seed=$3

root=${MUTANT_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}

shopt -s nullglob
if [[ $unit == */* ]]; then
  folder=${unit%%/*}
  sources=("$root/rtl/$folder/gmb_${folder}_${unit#*/}"*.sv)
else
  sources=("$root/rtl/$unit"/*.sv)
fi
if [[ ${#sources[@]} -eq 0 ]]; then
  echo "draw.sh: no RTL files for $unit" >&2
  exit 1
fi

# New table
if [[ ! -f $table ]]; then
  mkdir -p "$(dirname "$table")"
  {
    echo "# Deliberate test bugs: one-line RTL faults, each applied only to a copy of"
    echo "# the RTL under build/mutants/, never to rtl/."
    echo "# Rows are only appended. A row leaves only if it does not build or its line is gone."
    printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
  } > "$table"
fi

# Logic lines: assignments, conditions and returns, not declarations,
# comments or generate branches
candidates=$(cd "$root" && grep -nE \
  '^\s*((assign\s+)?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*\s*(<=|=)\s*[^=]|(end else )?if \(|return\s)' \
  "${sources[@]#"$root"/}" |
  grep -vE ':[0-9]+:\s*(//|(localparam|parameter|logic|wire|int|typedef|input|output|genvar|for)\b)' |
  grep -vE 'begin : ' ||
  true)
if [[ -z $candidates ]]; then
  echo "draw.sh: no logic lines in rtl/$unit" >&2
  exit 1
fi

# A fixed byte stream from the seed keeps the draw repeatable
seeded_stream() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}
drawn=$(shuf --random-source=<(seeded_stream "$seed") <<< "$candidates")

ROOT="$root" TABLE="$table" UNIT="$unit" COUNT="$count" SEED="$seed" DRAWN="$drawn" CLASS="$fault_class" \
  python3 - <<'PYTHON'
import os
import random
import re
import sys

root = os.environ["ROOT"]
table = os.environ["TABLE"]
unit = os.environ["UNIT"]
count = int(os.environ["COUNT"])
only_class = os.environ["CLASS"]
chooser = random.Random(int(os.environ["SEED"]))

IDENT = r"[A-Za-z_][A-Za-z0-9_]*"
OPERAND = r"(?:" + IDENT + r"(?:\[[^]]*\])?|'[01]|[0-9]+'[bdh][0-9a-fA-F_]+|[0-9]+)"


def condition_span(text):
    match = re.search(r"\bif \((.*)\)( begin)?$", text)
    return match


def invert_condition(text):
    match = condition_span(text)
    if not match:
        return None
    return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def stuck_enable(text):
    match = condition_span(text)
    if not match or "rst_n" in match.group(1):
        return None
    return text[:match.start(1)] + "1'b1" + text[match.end(1):]


def swap_and_or(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def expression_part(text):
    # Skip the target of an assignment so that <= is never taken as a compare.
    match = re.match(r"^(assign\s+)?" + IDENT + r"(\[[^]]*\])*\s*(<=|=)\s*", text)
    return match.end() if match else 0


def compare_off_by_one(text):
    start = expression_part(text)
    match = re.compile(r"(==|!=|<=|>=|<|>)\s*(" + OPERAND + r")").search(text, start)
    if not match:
        return None
    return text[:match.end(2)] + " + 1'b1" + text[match.end(2):]


def swap_plus_minus(text):
    start = expression_part(text)
    for old, new in ((" + ", " - "), (" - ", " + ")):
        place = text.find(old, start)
        if place >= 0:
            return text[:place] + new + text[place + len(old):]
    return None


def swap_mux_arms(text):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", text)
    if not match:
        return None
    return text[:match.start()] + "? " + match.group(2) + " : " + match.group(1) + ";"


def invert_value(text):
    start = expression_part(text)
    if start == 0 or not text.endswith(";"):
        return None
    return text[:start] + "~(" + text[start:-1] + ");"


def drop_reset_value(text, previous):
    if not re.search(r"if \(!rst_n\)", previous):
        return None
    match = re.match(r"^(" + IDENT + r"(?:\[[^]]*\])*)\s*<=\s*.+;$", text)
    if not match:
        return None
    return match.group(1) + " <= " + match.group(1) + ";"


OPERATORS = [
    ("invert_condition", "control", invert_condition),
    ("stuck_enable", "control", stuck_enable),
    ("swap_and_or", "control", swap_and_or),
    ("compare_off_by_one", "control", compare_off_by_one),
    ("drop_reset_value", "control", None),
    ("swap_plus_minus", "data", swap_plus_minus),
    ("swap_mux_arms", "data", swap_mux_arms),
    ("invert_value", "data", invert_value),
]

rows = []
with open(table) as handle:
    for line in handle:
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(line.rstrip("\n").split("\t"))
taken = {(row[2], row[3]) for row in rows}
next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
classes = {"control": 0, "data": 0}
for row in rows:
    if row[1] == unit:
        classes[row[4]] = classes.get(row[4], 0) + 1

added = []
for entry in os.environ["DRAWN"].splitlines():
    if len(added) == count:
        break
    path, number, _ = entry.split(":", 2)
    if (path, number) in taken:
        continue
    with open(os.path.join(root, path)) as handle:
        lines = handle.read().splitlines()
    text = lines[int(number) - 1].strip()
    previous = lines[int(number) - 2].strip() if int(number) > 1 else ""
    faults = []
    for name, fault_class, operator in OPERATORS:
        if only_class and fault_class != only_class:
            continue
        if name == "drop_reset_value":
            new = drop_reset_value(text, previous)
        else:
            new = operator(text)
        if new is not None and new != text:
            faults.append((fault_class, new))
    if not faults:
        continue
    wanted = min(classes, key=lambda name: (classes[name], name))
    preferred = [fault for fault in faults if fault[0] == wanted] or faults
    fault_class, new = chooser.choice(preferred)
    if "\t" in text or "\t" in new:
        continue
    classes[fault_class] += 1
    added.append(["m%03d" % next_id, unit, path, number, fault_class, text, new, ""])
    next_id += 1

if len(added) < count:
    sys.exit("draw.sh: only %d of %d %sfaults found in rtl/%s"
             % (len(added), count, only_class + " " if only_class else "", unit))

with open(table, "a") as handle:
    for row in added:
        handle.write("\t".join(row) + "\n")
for row in added:
    print("\t".join(row))
PYTHON
