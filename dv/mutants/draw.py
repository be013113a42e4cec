#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and pick their faults
# =============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["job", "rd", "wr", "ct", "fft", "nci", "cfe", "thr", "pk", "det", "ang", "cm", "dar", "bfp",
         "dcw", "gat"]

# The block-floating-point cube has no folder of its own. Its lines are taken
# out of the files that hold them as three units: the word's encode and decode
# functions (bfp), the Doppler-cube writer's block words and lane registers
# with the statements that size a half-line by DC_BFP (dcw), and eu_det's
# gather element, bin parity and decode (gat). An empty rule takes the file.
FEATURE_LINES = {
    "bfp": {"rtl/common/eu_bfp_pkg.sv": {}},
    "dcw": {
        "rtl/fft/eu_fft_dcw.sv": {
            "sections": ("Block words", "Lane registers"),
            "targets": ("half_beats", "half_bytes_q", "beat_end"),
        },
    },
    "gat": {
        "rtl/det/eu_det.sv": {"names": ("element", "snap_odd")},
        "rtl/det/eu_det_bfp.sv": {},
    },
}

# Rows per unit. The first draw took three from each of the ten units of
# release 1.0, and the four each of eu_ang, eu_cm and eu_dar and the four of
# the block-floating-point cube were added by later draws.
SHARE = {unit: 3 for unit in UNITS}
SHARE["ang"] = 4
SHARE["cm"] = 4
SHARE["dar"] = 4
SHARE["bfp"] = 1
SHARE["dcw"] = 2
SHARE["gat"] = 1
PER_CLASS = sum(SHARE.values()) // 2

UNIT_TEST = {
    "job": "tb_job",
    "rd": "tb_rd",
    "wr": "tb_wr",
    "ct": "tb_ct",
    "fft": "tb_fft",
    "nci": "tb_nci",
    "cfe": "tb_cfe",
    "thr": "tb_cfe",
    "pk": "tb_pkdet",
    "det": "tb_pkdet",
    "ang": "tb_ang",
    "cm": "tb_cm",
    "dar": "tb_dar",
    "bfp": "tb_bfp",
    "dcw": "tb_fft",
    "gat": "top_bfp_snap",
}

# Fault operators, in this fixed order
OPERATORS = [
    "invert-condition",
    "swap-and-or",
    "swap-eq-ne",
    "relational-bound",
    "constant-off-by-one",
    "stuck-at",
    "drop-term",
    "swap-subtraction",
    "bit-index",
]

CONTROL_WORDS = {
    "state", "valid", "ready", "busy", "idle", "done", "start", "last",
    "first", "full", "empty", "count", "cnt", "credit", "credits", "pending",
    "pend", "outstand", "outstanding", "abort", "flush", "err", "error", "en",
    "enable", "live", "active", "take", "accept", "push", "pop", "skip",
    "stall", "wrap", "ptr", "left", "owns", "grant", "req", "request", "ack",
    "issue", "fire", "halt", "run", "running", "hold", "end", "phase",
    "level", "room", "free", "sel", "select", "seen", "owed",
    "fetch", "advance", "rule", "beats", "step", "go", "stop", "wait",
    "cycle", "cycles", "update", "load", "clear", "init", "drain", "flag",
    "ok", "we", "re",
}

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "input", "output",
    "inout", "localparam", "parameter", "typedef", "import", "module",
    "function", "genvar", "always_ff", "always_comb", "always_latch",
    "always", "initial", "for", "assert", "assume", "cover", "package",
}

# names holding these are control wherever the word sits
CONTROL_SUBSTRINGS = (
    "valid", "ready", "state", "count", "busy", "idle", "done", "start", "last",
    "first", "pend", "credit", "abort", "flush", "err", "live", "active",
    "frozen", "enable", "grant", "stall",
)

KEYWORDS = {
    "if", "else", "assign", "return", "case", "unique", "priority", "begin",
    "end", "default", "endcase", "for",
}

IDENT = r"[A-Za-z_][\w$]*"
OPERAND = (
    r"(?:[A-Za-z_][\w$]*'\([^()]*\)|\d+'\([^()]*\)|[A-Za-z_][\w$.]*(?:\[[^\[\]]*\])*(?![\w$'])"
    r"|\d+'[sS]?[dDhHbB][0-9a-fA-F_]+|\d+)"
)
TOKEN = re.compile(r"<<<|>>>|<<=|>>=|<<|>>|<=|>=|->|=>|===|!==|==|!=|&&|\|\||<|>")


# =============================================================================
# Source scan
# =============================================================================

def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def bracket_depth(code):
    depth = []
    level = 0
    for char in code:
        if char == "]":
            level -= 1
        depth.append(level)
        if char == "[":
            level += 1

    # cast widths and replication counts count as selects
    opens = []
    for index, char in enumerate(code):
        if char == "(":
            opens.append(index)
        elif char == ")" and opens:
            start = opens.pop()
            if code[index + 1:index + 2] == "'" or code[index + 1:].lstrip().startswith("{"):
                for inner in range(start, index + 1):
                    depth[inner] += 1
    return depth


def candidate_lines(path):
    lines = open(path).read().split("\n")
    keep = []
    skip_stack = []
    skip_until_semicolon = False
    paren_skip = 0
    in_block_comment = False
    for number, raw in enumerate(lines, start=1):
        code = strip_comment(raw).strip()
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if code.startswith("/*"):
            in_block_comment = "*/" not in code
            continue

        # preprocessor
        if code.startswith("`ifndef SYNTHESIS"):
            skip_stack.append(True)
            continue
        if code.startswith("`ifdef SYNTHESIS"):
            skip_stack.append(True)
            continue
        if code.startswith("`ifdef") or code.startswith("`ifndef"):
            skip_stack.append(False)
            continue
        if code.startswith("`else"):
            if skip_stack:
                skip_stack[-1] = not skip_stack[-1]
            continue
        if code.startswith("`endif"):
            if skip_stack:
                skip_stack.pop()
            continue
        if any(skip_stack):
            continue

        # assertion macros and multi-line declarations
        if paren_skip > 0:
            paren_skip += code.count("(") - code.count(")")
            continue
        if code.startswith("`"):
            paren_skip = code.count("(") - code.count(")")
            continue
        if skip_until_semicolon:
            if code.endswith(";"):
                skip_until_semicolon = False
            continue
        if not code:
            continue
        first = re.match(r"[\w$`.]+", code)
        first = first.group(0) if first else ""
        declaration = (
            first in DECL_WORDS
            or code.startswith(".")
            or code.startswith("#")
            or re.match(rf"{IDENT}(::{IDENT})?\s*(#\s*\(|{IDENT}\s*\()", code)
            and first not in KEYWORDS
            or re.match(rf"{IDENT}(::{IDENT})?(\s*\[[^\]]*\])*\s+{IDENT}(\s*\[[^\]]*\])*\s*[,;=]", code)
            and first not in KEYWORDS
        )
        if declaration:
            if not code.endswith(";") and first not in ("always_ff", "always_comb", "always", "for"):
                skip_until_semicolon = True
            continue
        if "rst_ni" in code or "unused" in code or re.search(r":\s*gen_", code):
            continue
        keep.append((number, raw))
    return keep


# =============================================================================
# Fault operators
# =============================================================================

def nonblocking_position(code):
    level = 0
    for index, char in enumerate(code):
        if char == "[":
            level += 1
        elif char == "]":
            level -= 1
        elif level == 0 and code.startswith("<=", index):
            return index
        elif level == 0 and not (char.isalnum() or char in "_$. "):
            return -1
    return -1


def op_invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if match:
        start = match.end()
        level = 1
        for index in range(start, len(code)):
            if code[index] == "(":
                level += 1
            elif code[index] == ")":
                level -= 1
                if level == 0:
                    return code[:start] + "!(" + code[start:index] + ")" + code[index:]
        return None
    match = re.match(r"(\s*(assign\s+)?[\w$.\[\]: ]+?\s*(<=|=)\s*)([^?;]+?)(\s*\?)", code)
    balanced = match and all(match.group(4).count(a) == match.group(4).count(b) for a, b in ("()", "[]"))
    if balanced and "(" not in match.group(1):
        return match.group(1) + "!(" + match.group(4) + ")" + code[match.end(4):]
    return None


def first_token(code, wanted, replace):
    skip = nonblocking_position(code)
    depth = bracket_depth(code)
    for match in TOKEN.finditer(code):
        if match.start() == skip or depth[match.start()] > 0:
            continue
        if match.group(0) in wanted:
            return code[:match.start()] + replace[match.group(0)] + code[match.end():]
    return None


def op_swap_and_or(code):
    return first_token(code, ("&&", "||"), {"&&": "||", "||": "&&"})


def op_swap_eq_ne(code):
    return first_token(code, ("==", "!="), {"==": "!=", "!=": "=="})


def op_relational_bound(code):
    if re.match(r"\s*for\b", code):
        return None
    return first_token(code, ("<", "<=", ">", ">="), {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def op_constant_off_by_one(code):
    depth = bracket_depth(code)
    for match in re.finditer(r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|'([01])\b|(?<![\w'$])(\d+)(?![\w'.{])", code):
        if depth[match.start()] > 0:
            continue
        if match.group(1):
            width = int(match.group(1))
            radix = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
            value = int(match.group(4).replace("_", ""), radix)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            size = len(match.group(4)) if radix != 10 else 1
            digits = format(value, {10: "d", 16: "x", 2: "b"}[radix]).zfill(size)
            text = f"{width}'{match.group(2)}{match.group(3)}{digits}"
        elif match.group(5):
            text = "'1" if match.group(5) == "0" else "'0"
        else:
            text = str(int(match.group(6)) + 1)
        return code[:match.start()] + text + code[match.end():]
    return None


def op_stuck_at(code):
    depth = bracket_depth(code)
    pattern = rf"(&&|\|\|)\s*(!?)({OPERAND})(?=\s*(\)|&&|\|\||;|$|\?))"
    for match in re.finditer(pattern, code):
        if depth[match.start()] > 0 or re.fullmatch(r"\d.*", match.group(3)):
            continue
        constant = "1'b1" if match.group(1) == "&&" else "1'b0"
        return code[:match.start(2)] + constant + code[match.end(3):]
    return None


def op_drop_term(code):
    depth = bracket_depth(code)
    matches = [
        match for match in re.finditer(rf"(?<![+])\s*\+\s*({OPERAND})(?![\w(\['])", code)
        if depth[match.start()] == 0 and not code[match.end():].lstrip().startswith(("*", "+:", ":"))
    ]
    if not matches:
        return None
    match = matches[-1]
    return code[:match.start()] + code[match.end():]


def op_swap_subtraction(code):
    depth = bracket_depth(code)
    pattern = rf"(?<![\w$.\])'])({OPERAND})\s*-\s*({OPERAND})(?![\w(\['])"
    for match in re.finditer(pattern, code):
        if depth[match.start()] > 0 or code[match.end():].lstrip().startswith(("*", ":")):
            continue
        if match.group(1) == match.group(2):
            continue
        return code[:match.start()] + match.group(2) + " - " + match.group(1) + code[match.end():]
    return None


def op_bit_index(code):
    for match in re.finditer(r"([\w$\]])\[(\d+)\]", code):
        index = int(match.group(2))
        index = index - 1 if index > 0 else 1
        return code[:match.start(2)] + str(index) + code[match.end(2):]
    return None


OPERATOR_FUNCTIONS = {
    "invert-condition": op_invert_condition,
    "swap-and-or": op_swap_and_or,
    "swap-eq-ne": op_swap_eq_ne,
    "relational-bound": op_relational_bound,
    "constant-off-by-one": op_constant_off_by_one,
    "stuck-at": op_stuck_at,
    "drop-term": op_drop_term,
    "swap-subtraction": op_swap_subtraction,
    "bit-index": op_bit_index,
}


# =============================================================================
# Control or data
# =============================================================================

def identifiers(text):
    return re.findall(IDENT, re.sub(r"\d+'[sS]?[dDhHbB][0-9a-fA-F_]+", "", text))


def is_control(names):
    for name in names:
        if name.startswith(("St", "ST_")) or any(word in name.lower() for word in CONTROL_SUBSTRINGS):
            return True
        for part in name.lower().split("_"):
            stem = re.sub(r"(ing|ed|s)$", "", part)
            if part in CONTROL_WORDS or stem in CONTROL_WORDS or stem + "e" in CONTROL_WORDS:
                return True
    return False


def classify(code, statement_head):
    condition = re.search(r"\bif\s*\((.*)\)", code)
    if condition:
        return "control" if is_control(identifiers(condition.group(1))) else "data"
    head = statement_head or code
    target = re.match(r"\s*(assign\s+)?([\w$.]+)", head)
    if target and target.group(2) not in KEYWORDS:
        names = [target.group(2).split(".")[0]] + target.group(2).split(".")[1:]
        counter = rf"\b{re.escape(target.group(2))}\s*[+-]\s*(1|1'b1|\d+'d1)\b"
        if re.search(counter, head + " " + code):
            return "control"
        if re.search(r"(<=|=)", head) and is_control(names):
            return "control"
        if re.search(r"(<=|=)", head):
            return "data"
    return "control" if is_control(identifiers(code)) else "data"


def statement_heads(path):
    heads = {}
    head = None
    for number, raw in enumerate(open(path).read().split("\n"), start=1):
        code = strip_comment(raw).strip()
        if head is None or re.match(r"(assign\b|[\w$.]+(\s*\[[^\]]*\])*\s*(<=|=)[^=])", code):
            head = code
        heads[number] = head
        if code.endswith((";", "begin", "end")) or not code:
            head = None
    return heads


def section_titles(path):
    titles = {}
    title = ""
    lines = open(path).read().split("\n")
    for number, raw in enumerate(lines, start=1):
        if number + 1 < len(lines) and all(
            re.fullmatch(r"//\s*=+", lines[index].strip()) for index in (number - 1, number + 1)
        ):
            title = lines[number].strip()[2:].strip()
        titles[number] = title
    return titles


def feature_unit(path, number, raw, head, titles):
    for unit, files in FEATURE_LINES.items():
        if path not in files:
            continue
        rule = files[path]
        if not rule or titles.get(number) in rule.get("sections", ()):
            return unit
        code = strip_comment(raw)
        target = re.match(r"\s*(assign\s+)?([\w$]+)", head or code)
        if target and target.group(2) in rule.get("targets", ()):
            return unit
        if any(re.search(rf"\b{name}\b", code) for name in rule.get("names", ())):
            return unit
    return None


# =============================================================================
# Draw
# =============================================================================

def seeded_source(seed, directory):
    path = os.path.join(directory, "random_source")
    with open(path, "wb") as stream:
        stream.write(hashlib.shake_256(seed.encode()).digest(1 << 20))
    return path


def pick_operator(path, number, code):
    applicable = []
    for name in OPERATORS:
        new = OPERATOR_FUNCTIONS[name](code)
        if new is not None and new != code:
            applicable.append((name, new))
    if not applicable:
        return None
    digest = int(hashlib.sha1(f"{path}:{number}".encode()).hexdigest(), 16)
    return applicable[digest % len(applicable)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--seed", default="eupen-mutants-1")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--append", action="store_true")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        if not args.append:
            sys.exit(f"{args.table} exists, a later draw must use --append")
        existing = [line.split("\t") for line in open(args.table) if line.strip() and not line.startswith("#")]
        existing = [row for row in existing if row[0] != "id"]
    taken = {(row[2], row[3]) for row in existing}

    # all code lines of the units, those of the feature units last
    candidates = []
    feature_candidates = []
    sources = {}
    paths = [
        (unit, f"rtl/{unit}/{name}")
        for unit in UNITS if unit not in FEATURE_LINES
        for name in sorted(os.listdir(os.path.join(args.root, "rtl", unit)))
        if name.endswith(".sv") and not name.endswith("_pkg.sv")
    ]
    listed = {path for _, path in paths}
    paths += [(unit, path) for unit, files in FEATURE_LINES.items() for path in files if path not in listed]
    for unit, path in paths:
        heads = statement_heads(os.path.join(args.root, path))
        titles = section_titles(os.path.join(args.root, path))
        for number, raw in candidate_lines(os.path.join(args.root, path)):
            owner = feature_unit(path, number, raw, heads.get(number), titles) or unit
            sources[(path, str(number))] = (owner, raw, heads.get(number))
            (feature_candidates if owner in FEATURE_LINES else candidates).append(f"{path}:{number}")
    candidates += feature_candidates

    digest = hashlib.sha256(
        "".join(f"{entry}:{sources[tuple(entry.rsplit(':', 1))][1]}\n" for entry in candidates).encode()
    ).hexdigest()[:16]

    # one shuffle, walked until every quota is met
    with tempfile.TemporaryDirectory() as directory:
        source = seeded_source(args.seed, directory)
        shuffled = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(candidates) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()

    # a later draw refills the quotas left open by rows that left the table
    unit_count = {unit: 0 for unit in UNITS}
    class_count = {"control": 0, "data": 0}
    for row in existing:
        unit_count[row[1]] += 1
        class_count[row[4]] += 1
    faults = {}
    offers = {unit: set() for unit in UNITS}
    for entry in shuffled:
        path, number = entry.rsplit(":", 1)
        unit, raw, head = sources[(path, number)]
        code = strip_comment(raw).strip()
        picked = pick_operator(path, number, code)
        if picked is not None and (path, number) not in taken:
            faults[entry] = picked + (classify(code, head),)
            offers[unit].add(faults[entry][2])

    # Some units offer one class only (eu_bfp_pkg and eu_det's gather lines
    # are all data), so a row is taken only if the units still open can then
    # fill both classes.
    def fits(unit, kind):
        for wanted in class_count:
            left = PER_CLASS - class_count[wanted] - (kind == wanted)
            owed = sum(
                SHARE[other] - unit_count[other] - (other == unit)
                for other in UNITS
                if offers[other] == {wanted}
            )
            if owed > left:
                return False
        return True

    rows = []
    for entry in shuffled:
        path, number = entry.rsplit(":", 1)
        if entry not in faults:
            continue
        unit, raw, head = sources[(path, number)]
        if unit_count[unit] >= SHARE[unit]:
            continue
        code = strip_comment(raw).strip()
        operator, new_code, kind = faults[entry]
        if class_count[kind] >= PER_CLASS or not fits(unit, kind):
            continue
        comment = raw.strip()[len(code):]
        unit_count[unit] += 1
        class_count[kind] += 1
        rows.append([unit, path, number, kind, operator, UNIT_TEST[unit], raw.strip(), new_code + comment])
        if len(existing) + len(rows) == sum(SHARE.values()):
            break

    if not rows:
        sys.exit(f"every quota of {args.table} is met, no row drawn")
    first_id = max([int(row[0][1:]) for row in existing], default=0) + 1
    mode = "a" if existing else "w"
    with open(args.table, mode) as table:
        if not existing:
            table.write(
                "# Deliberate test bugs. Each row is one fault that dv/mutants/run_mutant.sh applies\n"
                "# to a copy of the RTL under build/mutants/<id>/, never to rtl/ itself.\n"
                f"# Drawn by dv/mutants/draw.py with seed {args.seed} from {len(candidates)} code lines,\n"
                f"# source digest {digest}.\n"
            )
            table.write("\t".join(["id", "unit", "file", "line", "class", "operator", "test", "old", "new"]) + "\n")
        else:
            drawn = ", ".join(sorted({row[0] for row in rows}))
            table.write(f"# Added by a later draw with seed {args.seed} from {len(candidates)} code lines, "
                        f"source digest {digest}, rows of {drawn}.\n")
        for offset, row in enumerate(rows):
            table.write("\t".join([f"M{first_id + offset:02d}"] + row) + "\n")
    print(f"{len(rows)} rows written to {args.table}: {class_count}")


if __name__ == "__main__":
    main()
