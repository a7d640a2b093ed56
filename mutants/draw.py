#!/usr/bin/env python3
# ============================================================================
# draw.py : draws mutant lines with shuf and picks their faults
# ============================================================================

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "mutants" / "table.csv"
SEED = REPO / "mutants" / "seed.txt"
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# The wrappers are tested on their own, and the top level holds only
# wiring and build tie-offs
EXCLUDED = {"stl_fifo.v", "stl_ram_1r1w.v", "stl_top.v"}

# Quickest list line that runs each file, a unit test where one exists
UNIT_TEST = {
    "stl_ingress.v":     "default  dv/units/ingress/test_stl_ingress.py  stl_ingress",
    "stl_hash.v":        "default  dv/units/ingress/test_stl_ingress.py  stl_ingress",
    "stl_csr.v":         "default  dv/units/csr/test_stl_csr.py  stl_csr  timeout=300",
    "stl_csr_axil.v":    "default  dv/units/csr/test_stl_csr.py  stl_csr  timeout=300",
    "stl_csr_check.v":   "default  dv/units/csr/test_stl_csr.py  stl_csr  timeout=300",
    "stl_csr_engine.v":  "default  dv/units/csr/test_stl_csr.py  stl_csr  timeout=300",
    "stl_csr_edit.v":    "default  dv/units/csr/test_stl_csr.py  stl_csr  timeout=300",
    "stl_csr_pools.v":   "default  dv/units/csr/test_stl_csr.py  stl_csr  timeout=300",
    "stl_ttree.v":       "default  dv/units/ttree/test_stl_ttree.py  stl_ttree  SLOT_W=5  POOL_W=3",
    "stl_p2c.v":         "default  dv/units/p2c/test_stl_p2c.py  stl_p2c",
    "stl_p2c_ring.v":    "default  dv/units/p2c/test_stl_p2c.py  stl_p2c",
    "stl_p2c_key.v":     "default  dv/units/p2c/test_stl_p2c.py  stl_p2c",
    "stl_recip.v":       "default  dv/units/p2c/test_stl_p2c.py  stl_p2c",
    "stl_ftab.v":        "default  dv/units/ftab/test_stl_ftab.py  stl_ftab  BKT_W=5  SLOT_W=6  timeout=300",
    "stl_ftab_merge.v":  "default  dv/units/ftab/test_stl_ftab.py  stl_ftab  BKT_W=5  SLOT_W=6  timeout=300",
    "stl_ftab_store.v":  "default  dv/units/ftab/test_stl_ftab.py  stl_ftab  BKT_W=5  SLOT_W=6  timeout=300",
    "stl_secded_enc.v":  "default  dv/units/ftab/test_stl_ftab.py  stl_ftab  BKT_W=5  SLOT_W=6  timeout=300",
    "stl_secded_dec.v":  "default  dv/units/ftab/test_stl_ftab.py  stl_ftab  BKT_W=5  SLOT_W=6  timeout=300",
    "stl_conn.v":        "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_conn_cfg.v":    "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_conn_lane.v":   "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_conn_maps.v":   "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_conn_pair.v":   "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_conn_store.v":  "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_conn_walk.v":   "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_tick.v":        "default  dv/units/conn/test_stl_conn.py  stl_conn",
    "stl_sync.v":        "default  dv/units/sync/test_stl_sync.py  stl_sync",
    "stl_sync_crc.v":    "default  dv/units/sync/test_stl_sync.py  stl_sync",
    "stl_sync_emit.v":   "default  dv/units/sync/test_stl_sync.py  stl_sync",
    "stl_sync_proto.v":  "default  dv/units/sync/test_stl_sync.py  stl_sync",
    "stl_sync_queue.v":  "default  dv/units/sync/test_stl_sync.py  stl_sync",
    "stl_sync_rx.v":     "default  dv/units/sync/test_stl_sync.py  stl_sync",
    "stl_out.v":         "default  dv/units/out/test_stl_out.py  stl_out",
    "stl_out_evq.v":     "default  dv/units/out/test_stl_out.py  stl_out",
}
TOP_TEST = "default  dv/tests/test_smoke.py  stl_top"

# Names that mark a statement as control logic
CONTROL_NAMES = re.compile(
    r"valid|ready|state|_en\b|_en_|enable|accept|grant|busy|done|init|count|cnt|"
    r"pend|full|empty|stall|credit|start|last|req|ack|push|pop|take|fire|"
    r"hit|match|armed|active|phase|ptr|head|tail|wrap|turn|load_group|pick|"
    r"cycle|timer|phase|step|mode|abort|error|drop|retry|flush",
    re.IGNORECASE,
)

DECLARATION = re.compile(
    r"^\s*(input|output|inout|parameter|localparam|integer|genvar|wire|reg|function|"
    r"endfunction|task|endtask|module|endmodule|generate|endgenerate|`)\b"
)


# ----------------------------------------------------------------------------
# Source reading
# ----------------------------------------------------------------------------

def code_lines(path):
    result = []
    in_block = False
    for raw in path.read_text().splitlines():
        text = ""
        index = 0
        while index < len(raw):
            if in_block:
                end = raw.find("*/", index)
                if end < 0:
                    index = len(raw)
                else:
                    in_block = False
                    index = end + 2
            elif raw.startswith("/*", index):
                in_block = True
                index += 2
            elif raw.startswith("//", index):
                break
            else:
                text += raw[index]
                index += 1
        result.append(text.rstrip())
    return result


def read_defines():
    defines = {}
    for raw in (REPO / "rtl" / "stl_defs.vh").read_text().splitlines():
        match = re.match(r"\s*`define\s+(\w+)\s+(.*?)\s*(//.*)?$", raw)
        if match:
            defines[match.group(1)] = match.group(2)
    return defines


def is_logic(code):
    stripped = code.strip()
    if not stripped:
        return False
    if DECLARATION.match(stripped) and "=" not in stripped:
        return False
    if re.match(r"^(input|output|inout|parameter|localparam|function|module|`)", stripped):
        return False
    if stripped.startswith((".", ")", "(", "end", "else begin", "begin", "default")):
        return False
    if re.match(r"^(for|while|repeat|case|casez|always|initial)\b", stripped):
        return False
    if re.search(r"begin\s*:\s*g_\w+$", stripped):
        return False
    if re.match(r"^[\w`']+(\s*,\s*[\w`']+)*\s*:\s*(begin)?$", stripped):
        return False
    return True


# ----------------------------------------------------------------------------
# Expression helpers
# ----------------------------------------------------------------------------

def split_statement(code):
    match = re.match(r"^(\s*(?:else\s+)?if\s*)(\(.*\))(\s*(begin)?\s*)$", code)
    if match and closing(code, match.start(2)) == match.end(2) - 1:
        return match.group(1), match.group(2), match.group(3)
    match = re.match(r"^(\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?"
                     r"[\w`.]+(?:\s*\[[^\]]*\])*\s*(?:<=|=)\s*)(.*)$", code)
    if match and not match.group(1).rstrip().endswith(("==", "!=")):
        return match.group(1), match.group(2), ""
    return "", code, ""


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def depths(text):
    result = []
    depth = 0
    for char in text:
        if char in "]}":
            depth -= 1
        result.append(depth)
        if char in "[{":
            depth += 1
    return result


def replace_first(expression, pattern, replacement, outside=True):
    level = depths(expression)
    for match in re.finditer(pattern, expression):
        if outside and level[match.start()] != 0:
            continue
        new = replacement(match) if callable(replacement) else replacement
        return expression[:match.start()] + new + expression[match.end():]
    return None


# ----------------------------------------------------------------------------
# Fault operators, in the order ties are broken
# ----------------------------------------------------------------------------

def op_equality(expression, head, defines):
    return replace_first(expression, r"(?<![=!<>])(==|!=)(?!=)",
                         lambda m: "!=" if m.group(1) == "==" else "==", outside=False)


def op_relation(expression, head, defines):
    return replace_first(expression, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                         lambda m: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m.group(1)])


def op_logic(expression, head, defines):
    return replace_first(expression, r"(&&|\|\|)",
                         lambda m: "||" if m.group(1) == "&&" else "&&", outside=False)


def op_invert(expression, head, defines):
    if re.match(r"^\s*(else\s+)?if\b", head) and expression.startswith("("):
        return "(!" + expression + ")"
    return None


def op_drop_not(expression, head, defines):
    return replace_first(expression, r"!(?!=)", "", outside=False)


def op_plus_one(expression, head, defines):
    return replace_first(expression, r"(?<=[\w\)\]}'])(\s*)([+-])(\s*)(1'b1|1'd1|1)(?![\w'])",
                         lambda m: m.group(1) + ("-" if m.group(2) == "+" else "+")
                         + m.group(3) + m.group(4))


def op_constant(expression, head, defines):
    return replace_first(expression, r"1'b([01])",
                         lambda m: "1'b1" if m.group(1) == "0" else "1'b0", outside=False)


def op_index(expression, head, defines):
    for match in re.finditer(r"\[(`?\w+)\]", expression):
        index = match.group(1)
        if index.isdigit():
            value = int(index)
            new = str(value - 1 if value > 0 else value + 1)
        elif index.startswith("`"):
            value = defines.get(index[1:], "")
            if not value.isdigit():
                continue
            new = f"{index}+1" if int(value) == 0 else f"{index}-1"
        else:
            continue
        return expression[:match.start()] + f"[{new}]" + expression[match.end():]
    return None


def op_arms(expression, head, defines):
    match = re.match(r"^(.*?\?\s*)([^?:]+?)(\s*:\s*)([^?:;]+?)(\s*;\s*)$", expression)
    if not match or "?" in match.group(1)[:-1].rstrip(" ?"):
        return None
    level = depths(expression)
    if level[match.start(3)] != 0 or level[match.start(2)] != 0:
        return None
    if match.group(1).count("(") != match.group(1).count(")"):
        return None
    if match.group(2).strip() == match.group(4).strip():
        return None
    return match.group(1) + match.group(4) + match.group(3) + match.group(2) + match.group(5)


def op_bitwise(expression, head, defines):
    return replace_first(expression, r"(?<=[\w\)\]}'] )([&|])(?= [\w(`{~!])",
                         lambda m: "|" if m.group(1) == "&" else "&")


def op_add(expression, head, defines):
    return replace_first(expression, r"(?<=[\w\)\]}'] )([+-])(?= [\w(`{])",
                         lambda m: "-" if m.group(1) == "+" else "+")


OPERATORS = [
    ("equality", op_equality),
    ("relation", op_relation),
    ("logic", op_logic),
    ("invert", op_invert),
    ("drop_not", op_drop_not),
    ("plus_one", op_plus_one),
    ("constant", op_constant),
    ("index", op_index),
    ("arms", op_arms),
    ("bitwise", op_bitwise),
    ("add", op_add),
]


def faults(code, defines):
    head, expression, tail = split_statement(code)
    found = []
    for name, operator in OPERATORS:
        new = operator(expression, head, defines)
        if new is not None and new != expression:
            found.append((name, head + new + tail))
    return found


# ----------------------------------------------------------------------------
# Control or data
# ----------------------------------------------------------------------------

def statement_head(lines, number):
    index = number - 1
    while index > 0:
        previous = lines[index - 1].strip()
        if not previous or previous.endswith((";", "begin", "end", "endcase", "else")) \
                or re.match(r"^(else\s+)?if\s*\(.*\)$", previous) or previous.endswith(":"):
            break
        index -= 1
    return lines[index]


def kind_of(lines, number):
    head = statement_head(lines, number).strip()
    code = lines[number - 1].strip()
    if re.search(r"\bif\s*\(", code) or re.match(r"^(else\s+)?if\b", head):
        return "control"
    target = re.match(r"^(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?([\w`]+)", head)
    if target and CONTROL_NAMES.search(target.group(1)):
        return "control"
    return "data"


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

def changed_lines(commit):
    """Line numbers of each RTL file that differ from a commit."""
    result = subprocess.run(
        ["git", "diff", "--unified=0", "--no-color", commit, "--", "rtl/"],
        cwd=REPO,
        capture_output=True,
        text=True,
        check=True,
    )
    changed = {}
    file = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            file = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and file:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            start, count = int(match.group(1)), int(match.group(2) or "1")
            changed.setdefault(file, set()).update(range(start, start + count))
    return changed


def candidates(defines, since=None):
    changed = changed_lines(since) if since else None
    pool = []
    for path in sorted((REPO / "rtl").glob("stl_*.v")):
        if path.name in EXCLUDED:
            continue
        lines = code_lines(path)
        for number, code in enumerate(lines, 1):
            if changed is not None and number not in changed.get(f"rtl/{path.name}", ()):
                continue
            if is_logic(code) and faults(code, defines):
                pool.append(f"rtl/{path.name}:{number}")
    return pool


def shuffle(items):
    result = subprocess.run(
        ["shuf", f"--random-source={SEED}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


BANNER = """\
# ============================================================================
# table.csv : deliberate test bugs, planted only in copies of the RTL
# ============================================================================
"""


def read_table():
    if not TABLE.is_file():
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def test_line(name, arguments):
    if arguments.unit_files is not None and name not in arguments.unit_files.split(","):
        return arguments.top_test
    return UNIT_TEST.get(name, arguments.top_test)


def main():
    parser = argparse.ArgumentParser(description="Add drawn mutant rows to the table.")
    parser.add_argument("--control", type=int, required=True, help="control rows to add")
    parser.add_argument("--data", type=int, required=True, help="data rows to add")
    parser.add_argument("--since", help="draw only lines added or changed since this commit")
    parser.add_argument("--top-test", default=TOP_TEST,
                        help="list line for files without a unit test")
    parser.add_argument("--unit-files",
                        help="comma-separated files that keep their unit test; the others take the top test")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    arguments = parser.parse_args()

    defines = read_defines()
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    used = {name: 0 for name, _ in OPERATORS}
    for row in rows:
        used[row["operator"]] = used.get(row["operator"], 0) + 1
    wanted = {"control": arguments.control, "data": arguments.data}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    sources = {}
    added = []
    for entry in shuffle(candidates(defines, arguments.since)):
        if not any(wanted.values()):
            break
        file, number = entry.rsplit(":", 1)
        number = int(number)
        if (file, number) in taken:
            continue
        if file not in sources:
            sources[file] = (code_lines(REPO / file), (REPO / file).read_text().splitlines())
        lines, raw = sources[file]
        kind = kind_of(lines, number)
        if wanted[kind] == 0:
            continue

        # Least used operator first, so the faults spread over the list
        options = faults(lines[number - 1], defines)
        order = [name for name, _ in OPERATORS]
        name, new_code = min(options, key=lambda option: (used[option[0]], order.index(option[0])))
        old = raw[number - 1]
        new = new_code + old[len(lines[number - 1]):]

        used[name] += 1
        wanted[kind] -= 1
        added.append({
            "id": f"m{next_id:02d}",
            "file": file,
            "line": str(number),
            "kind": kind,
            "operator": name,
            "old": old.strip(),
            "new": new.strip(),
            "test": test_line(Path(file).name, arguments),
            "waiver": "",
        })
        next_id += 1

    if any(wanted.values()):
        print(f"too few candidate lines, still wanted {wanted}", file=sys.stderr)
        return 1

    if arguments.dry_run:
        writer = csv.DictWriter(sys.stdout, fieldnames=COLUMNS)
        writer.writeheader()
        writer.writerows(added)
        return 0

    with open(TABLE, "w", newline="") as handle:
        handle.write(BANNER)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    print(f"added {len(added)} rows to {TABLE.relative_to(REPO)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
