#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw mutant lines and faults into mutants.csv
# ============================================================================
import argparse
import csv
import hashlib
import io
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FILE_LIST = ROOT / "rtl" / "tdmc_top.f"
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "unit", "kind", "old text", "new text", "test", "status"]

# ============================================================================
# Units and their tests
# ============================================================================
UNITS = [
    ("port",     r"tdmc_port|tdmc_ram_1r1w"),
    ("admit",    r"tdmc_admit|tdmc_qos_bucket|tdmc_map_decode|tdmc_region_lut|tdmc_hazard|"
                 r"tdmc_addr_map"),
    ("sched",    r"tdmc_sched|tdmc_age_matrix|tdmc_timing"),
    ("maint",    r"tdmc_refresh|tdmc_init|tdmc_phy_hs|tdmc_dfi"),
    ("datapath", r"tdmc_enc_|tdmc_dec_|tdmc_dbi_|tdmc_popcount|tdmc_cas_delay|"
                 r"tdmc_phase_align|tdmc_wpath|tdmc_rpath"),
    ("csr",      r"tdmc_apb_slave|tdmc_csr|tdmc_errmgr|tdmc_scrub|tdmc_profiler|tdmc_sync2"),
]

EXCLUDED = re.compile(r"(_pkg|_if|tdmc_top|fakeregfile\w*|_chk|_bind)\.sv$")


def unit_test(unit):
    return f"make -f dv/unit/{unit}/unit.mk run"


def unit_of(name):
    for unit, pattern in UNITS:
        if re.match(pattern, name):
            return unit
    return None


# ============================================================================
# Line filter
# ============================================================================
DECL_START = re.compile(
    r"^(module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|"
    r"byte|int|integer|genvar|localparam|parameter|typedef|function|endfunction|task|"
    r"endtask|always_ff|always_comb|always_latch|always|initial|generate|endgenerate|"
    r"endcase|default:|assert|assume|cover)\b|^[`$]")
TYPED_DECL = re.compile(r"^\w+(::\w+)?(\s+(signed|unsigned))?\s*(\[[^\]]*\]\s*)*"
                        r"\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;$")
BLOCK_ONLY = re.compile(r"^(end\b.*|begin\b.*|else|else begin|\)|\);|\) \(|\)\s*\w+\s*\(|"
                        r"\w+\s*#?\s*\(|\w+:\s*begin|[\w, ]+:)$")
CONTROL_WORDS = re.compile(
    r"state|fsm|valid|ready|req|gnt|grant|ack|busy|pend|full|empty|count|cnt|credit|token|"
    r"quota|enable|_en\b|\ben_|sel|start|done|issue|stall|hold|wait|idle|tick|timer|ptr|"
    r"head|tail|last|first|cancel|drop|flush|\bwe\b|\bre\b|_we\b|_re\b|rst|reset|hit|"
    r"open|close|window|due|_ok\b|clear|active|win|pick|push|pop|phase_q|mode")
HANDSHAKE_WORDS = re.compile(
    r"valid|ready|req\b|_req|gnt|grant|ack|_en\b|enable|clear|_ok\b|done|busy|full|empty|"
    r"state|count|cnt|ptr|pend|consume|ready_mask|upper_mask")
DATA_WORDS = re.compile(
    r"data|ecc|check|synd|addr|mask|dbi|strb|flag|bits|byte|beat|word|resp|_id\b|\bid|len|"
    r"size|burst|row|col|bank|key|region|pol|code|lane|_sum\\b|rose|fell|flip|lfsr|total|"
    r"position|cs_n|odt|cke|incr|offset|value|info|tag|merge|stored|term|ones|invert|contra|"
    r"line\b|status")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|while|for|case|unique\s+case)\s*\(")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def active_lines(lines):
    # Lines inside a conditional-compile branch that the unit builds leave out
    # (the ASAP7 macro tiling) are skipped, because no test could see them.
    stack = []
    for number, text in enumerate(lines, 1):
        word = text.strip().split()
        head = word[0] if word else ""
        if head in ("`ifdef", "`ifndef"):
            stack.append(head == "`ifndef")
            continue
        if head == "`else":
            stack[-1] = not stack[-1]
            continue
        if head == "`endif":
            stack.pop()
            continue
        if all(stack):
            yield number, text


def classify(code):
    # Conditions, handshakes, counters and selects are control, the values
    # that they steer are data
    body = re.sub(r"^\w+:\s+(?!=)", "", code.strip())
    if CONDITION.match(body):
        return "control"
    target = re.match(r"^(assign\s+)?([\w.\[\]]+?)\s*(<=|=)[^=]", body)
    if not target:
        return "control" if CONTROL_WORDS.search(body) or re.search(r"&&|\|\|", body) else "data"
    name = re.sub(r"\[[^\]]*\]", "", target.group(2)).split(".")[-1]
    if HANDSHAKE_WORDS.search(name) or not DATA_WORDS.search(name):
        return "control"
    return "data"


# ============================================================================
# Fault operators
# ============================================================================
def split_assignment(code):
    # Offset of the right-hand side, so that "<=" of a nonblocking assignment
    # is never taken for a comparison
    match = re.match(r"^\s*(\w+:\s+)?(assign\s+)?[\w.\[\]:+\-*' {},]+?\s*(<=|=)(?![=])\s*", code)
    if match and "(" not in match.group(0) and not CONDITION.match(code.strip()):
        return match.end()
    return 0


def masked(code, start):
    # Positions at bracket depth zero, outside literals, from start on
    depth = 0
    keep = []
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        keep.append(index >= start and depth == 0 and char != "[")
    return keep


def find_tokens(code, start, pattern):
    keep = masked(code, start)
    return [m for m in re.finditer(pattern, code) if keep[m.start()]]


def op_eq_swap(code, start):
    for m in find_tokens(code, start, r"(?<![=!<>])(==|!=)(?!=)"):
        new = "!=" if m.group(1) == "==" else "=="
        return code[:m.start()] + new + code[m.end():]
    return None


def op_rel_swap(code, start):
    table = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for m in find_tokens(code, start, r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])"):
        if code[:m.start()].rstrip().endswith("@(posedge") or "'(" in code[m.start():m.start() + 2]:
            continue
        return code[:m.start()] + table[m.group(1)] + code[m.end():]
    return None


def op_logic_swap(code, start):
    for m in find_tokens(code, start, r"(&&|\|\|)"):
        new = "||" if m.group(1) == "&&" else "&&"
        return code[:m.start()] + new + code[m.end():]
    return None


def op_bit_swap(code, start):
    for m in find_tokens(code, start, r"(?<![&|~^])([&|])(?![&|=])"):
        before = code[:m.start()].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]}'"):
            new = "|" if m.group(1) == "&" else "&"
            return code[:m.start()] + new + code[m.end():]
    return None


def op_arith_swap(code, start):
    for m in find_tokens(code, start, r"(?<![+\-])([+\-])(?![+\-:=>])"):
        before = code[:m.start()].rstrip()
        if before and (before[-1].isalnum() or before[-1] in "_)]}"):
            new = "-" if m.group(1) == "+" else "+"
            return code[:m.start()] + new + code[m.end():]
    return None


def op_invert_condition(code, start):
    m = re.match(r"^(\s*(end\s+)?(else\s+)?(if|while)\s*)\(", code)
    if not m:
        return None
    depth = 0
    for index in range(m.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[m.end():index]
            return code[:m.end()] + "!(" + inner + ")" + code[index:]
    return None


def op_const_flip(code, start):
    for m in find_tokens(code, start, r"1'b([01])\b"):
        new = "1'b0" if m.group(1) == "1" else "1'b1"
        return code[:m.start()] + new + code[m.end():]
    return None


def operand_end(code, index):
    # End of one operand after a binary operator, or None where the operand
    # is followed by an operator of higher precedence
    while index < len(code) and code[index] == " ":
        index += 1
    while index < len(code) and code[index] in "!~":
        index += 1
    if index < len(code) and code[index] == "(":
        depth = 0
        for scan in range(index, len(code)):
            depth += {"(": 1, ")": -1}.get(code[scan], 0)
            if depth == 0:
                index = scan + 1
                break
        else:
            return None
    else:
        m = re.match(r"[\w.']+(\[[^\]]*\])*", code[index:])
        if not m or not m.group(0):
            return None
        index += m.end()
    rest = code[index:].lstrip()
    if rest == "" or rest[0] in ");,?" or rest.startswith(("&&", "||")):
        return index
    return None


def op_drop_term(code, start):
    for m in find_tokens(code, start, r"\s*(&&|\|\|)"):
        end = operand_end(code, m.end())
        if end is not None:
            return code[:m.start()] + code[end:]
    return None


def op_off_by_one(code, start):
    for m in find_tokens(code, start, r"\b(\d+)'d(\d+)\b"):
        width, value = int(m.group(1)), int(m.group(2))
        value = value + 1 if value + 1 < (1 << width) else value - 1
        return code[:m.start()] + f"{width}'d{value}" + code[m.end():]
    for m in find_tokens(code, start, r"(?<![\w'.])(\d+)(?![\w'.])"):
        if re.search(r"#\s*\($|\b\w+\($", code[:m.start()]):
            continue
        return code[:m.start()] + str(int(m.group(1)) + 1) + code[m.end():]
    return None


def op_ternary_swap(code, start):
    keep = masked(code, start)
    question = next((i for i, c in enumerate(code) if c == "?" and keep[i]), None)
    if question is None:
        return None
    depth = 0
    colon = None
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif char == "?" and depth == 0:
            return None
        elif char == ":" and depth == 0:
            colon = index
            break
    if colon is None:
        return None
    depth = 0
    stop = len(code)
    for index in range(colon + 1, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                stop = index
                break
            depth -= 1
        elif char in ";,?" and depth == 0:
            stop = index
            break
    first = code[question + 1:colon].strip()
    second = code[colon + 1:stop].strip()
    if not first or not second or first == second:
        return None
    return code[:question + 1] + f" {second} : {first}" + code[stop:]


OPERATORS = [
    op_eq_swap, op_rel_swap, op_logic_swap, op_bit_swap, op_arith_swap, op_invert_condition,
    op_const_flip, op_drop_term, op_off_by_one, op_ternary_swap,
]


def mutate(text, ident):
    # Operators are tried in a fixed order rotated by the row id, and the
    # first one that applies gives the fault
    code = code_part(text)
    comment = text[len(code):]
    start = split_assignment(code)
    first = (ident - 1) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        new = OPERATORS[(first + step) % len(OPERATORS)](code, start)
        if new is not None and new != code:
            return new.strip() + comment
    return None


# ============================================================================
# Candidates
# ============================================================================
def candidates():
    rows = []
    for entry in FILE_LIST.read_text().split():
        path = ROOT / entry
        if EXCLUDED.search(entry):
            continue
        unit = unit_of(path.name)
        if unit is None:
            sys.exit(f"no unit for {entry}")
        lines = path.read_text().splitlines()
        in_enum = False
        for number, text in active_lines(lines):
            code = code_part(text).strip()
            if not code:
                continue
            if code.startswith("typedef"):
                in_enum = not code.endswith(";")
            if in_enum:
                in_enum = not code.startswith("}")
                continue
            if DECL_START.match(code) or TYPED_DECL.match(code) or BLOCK_ONLY.match(code):
                continue
            if any(op(code_part(text), split_assignment(code_part(text))) for op in OPERATORS):
                rows.append((entry, number, unit, classify(code), text.strip()))
    return rows


def random_source(seed, size=1 << 20):
    # SHA-256 counter stream, so shuf draws the same lines for the same seed
    stream = io.BytesIO()
    counter = 0
    while stream.tell() < size:
        stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        counter += 1
    return stream.getvalue()


def shuf_draw(items, count, source):
    text = "".join(f"{entry}:{number}\n" for entry, number, *_ in items)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.split()


# ============================================================================
# Table
# ============================================================================
def read_table(path):
    header, rows = [], []
    if path.exists():
        lines = path.read_text().splitlines(keepends=True)
        header = [line for line in lines if line.startswith("#")]
        body = "".join(line for line in lines if not line.startswith("#"))
        rows = list(csv.DictReader(io.StringIO(body)))
    return header, rows


def write_table(path, header, rows):
    out = io.StringIO()
    out.writelines(header)
    writer = csv.DictWriter(out, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    path.write_text(out.getvalue())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="talitha-dmc-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--add", action="store_true",
                        help="append a later draw to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    args = parser.parse_args()

    pool = candidates()
    if args.list:
        for entry, number, unit, kind, text in pool:
            print(f"{kind:8s} {unit:9s} {entry}:{number}: {text}")
        return 0

    header, rows = read_table(TABLE)
    if rows and not args.add:
        sys.exit("mutants.csv holds a draw already; a later draw uses --add and a new seed")
    if args.add and any(args.seed in line for line in header):
        sys.exit(f"seed {args.seed} was drawn already")

    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random_source_{args.seed}.bin"
    source.write_bytes(random_source(args.seed))

    taken = {(row["file"], int(row["line"])) for row in rows}
    picked = []
    for kind, count in (("control", args.control), ("data", args.data)):
        items = [item for item in pool if item[3] == kind and item[:2] not in taken]
        drawn = set(shuf_draw(items, count, source))
        picked += [item for item in items if f"{item[0]}:{item[1]}" in drawn]

    version = subprocess.run(["shuf", "--version"], capture_output=True, text=True).stdout
    if not header:
        header = [
            "# Deliberate test bugs. Each row is a one-line fault that run_mutants.py applies\n",
            "# to a copy of rtl/ under build/mutants/<id>/. The product RTL is never changed.\n",
        ]
    header.append(
        f"# draw {args.seed}: {len(pool)} candidate lines, {version.splitlines()[0]}, "
        f"command per kind: shuf -n {{{args.control},{args.data}}} "
        f"--random-source=build/mutants/random_source_{args.seed}.bin "
        f"(SHA-256 counter stream of the seed, written by draw_mutants.py)\n")

    # Rows that left the table keep their ids retired
    ident = max((int(row["id"][1:]) for row in rows), default=0)
    for entry, number, unit, kind, text in sorted(picked, key=lambda item: (item[3], item[0], item[1])):
        ident += 1
        new = mutate(text, ident)
        rows.append({
            "id": f"m{ident:02d}", "file": entry, "line": str(number), "unit": unit,
            "kind": kind, "old text": text, "new text": new, "test": unit_test(unit),
            "status": "not run",
        })
    write_table(TABLE, header, rows)
    print(f"{len(picked)} rows drawn into {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
