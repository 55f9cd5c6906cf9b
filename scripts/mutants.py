#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
NOTE = ("# Deliberate test bugs. scripts/mutants.py applies each row to its own copy of the design "
        "in build/mutants/<id>/ and runs the named test there. The sources are never changed.")
SEED = "belvedere-tm"
SHUF = 'shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$0" -nosalt </dev/zero 2>/dev/null)'
UNITS = ["bv_commit", "bv_adm", "bv_acct", "bv_csr", "bv_top", "bv_pfc", "bv_ecn", "bv_stat", "bv_pwr"]
OPERATORS = ["eq_ne", "lt_le", "and_or", "add_sub", "invert_cond", "stuck_enable", "off_by_one"]

ENABLE = re.compile(r"\b[a-z]\w*?(?:_en|_enable|_valid|_ready|_we|_wr|_rd|_load|_take|_push|_pop)(?:_s\d+)?\b(\s*\[[^\]]*\])?")
CONTROL = re.compile(r"\b(?:if|case)\s*\(|\?|\b\w*(?:valid|ready|_en|enable|state|sel|xoff|pending|commit|busy)\w*\b")
SKIP = re.compile(r"^\s*(?:input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|"
                  r"function|task|for\b|always\b|initial\b|`|\.[A-Z]|\w+\s*,?\s*$)|\brst\w*\b")
LITERAL = re.compile(r"(?<![\w'])(\d+)?'([sS]?)([bdhoBDHO])([0-9a-fA-F_]+)\b|(?<![\w'.$])(\d+)(?![\w'.])")


def span(code):
    """start and end of the part of a line that a fault may touch"""
    head = re.match(r"\s*(?:end\s+)?(?:else\s+)?(?:if|case)\s*\(|\s*\.\w+\s*\(", code)
    if head:
        depth = 1
        for pos in range(head.end(), len(code)):
            depth += {"(": 1, ")": -1}.get(code[pos], 0)
            if depth == 0:
                return head.end(), pos
        return None
    assign = re.match(r"\s*(?:assign\s+)?[^=<>!?()]*?(?:<=|=)(?!=)", code)
    return (assign.end() if assign else 0), len(code.rstrip().rstrip(";"))


def mask(text):
    """blank out selects and replication counts so that width arithmetic is never mutated"""
    out, depth = [], 0
    for char in text:
        depth += char == "["
        out.append(char if depth == 0 else " ")
        depth -= char == "]" and depth > 0
    return re.sub(r"\{\s*(?:\([^{}]*\)|\w+)\s*(?=\{)", lambda found: "{" + " " * (len(found.group()) - 1), "".join(out))


def mutate(code, operator, variant):
    bounds = span(code)
    if bounds is None:
        return None
    start, end = bounds
    part = mask(code[start:end])

    def swap(pattern, table):
        found = re.search(pattern, part)
        if not found:
            return None
        at = start + found.start()
        return code[:at] + table[found.group()] + code[at + len(found.group()):]

    if operator == "eq_ne":
        return swap(r"(?<![=!<>])(?:==|!=)(?!=)", {"==": "!=", "!=": "=="})
    if operator == "lt_le":
        return swap(r"(?<![<>=!])(?:<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})
    if operator == "and_or":
        return swap(r"&&|\|\||(?<![&|~^])[&|](?![&|=])", {"&&": "||", "||": "&&", "&": "|", "|": "&"})
    if operator == "add_sub":
        return swap(r"(?<![+\-eE'])[+\-](?![+\-:=])", {"+": "-", "-": "+"})
    if operator == "invert_cond":
        if re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\(", code):
            return code[:start] + "!(" + code[start:end] + ")" + code[end:]
        depth = 0
        for pos, char in enumerate(part):
            depth += {"(": 1, ")": -1}.get(char, 0)
            if char == "?" and depth == 0 and part[:pos].strip():
                lead = len(part[:pos]) - len(part[:pos].lstrip())
                return (code[:start + lead] + "!(" + code[start + lead:start + pos].rstrip() + ") "
                        + code[start + pos:])
        return None
    if operator == "stuck_enable":
        found = ENABLE.search(code, start, end)
        if not found:
            return None
        return code[:found.start()] + ("1'b1" if variant % 2 else "1'b0") + code[found.end():]
    if operator == "off_by_one":
        for found in LITERAL.finditer(part):
            size, signed, base, digits, plain = found.groups()
            if plain is not None:
                value = int(plain)
                text = str(value - 1 if value else 1)
            else:
                radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
                value = int(digits.replace("_", ""), radix)
                value = value - 1 if value else 1
                text = f"{size or ''}'{signed}{base}{format(value, {2: 'b', 10: 'd', 16: 'x', 8: 'o'}[radix])}"
            at = start + found.start()
            return code[:at] + text + code[at + len(found.group()):]
        return None
    raise ValueError(operator)


def read_table(path):
    notes, rows = [], []
    for text in path.read_text().splitlines() if path.exists() else []:
        if text.startswith("#"):
            notes.append(text)
        elif text.strip() and text.split("\t")[0] != "id":
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: unparsed row in {path}: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return notes or [NOTE], rows


def write_table(path, notes, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = notes + ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def unit_files(args):
    if args.files:
        return args.files
    flist = (ROOT / os.environ.get("BV_FLIST", "rtl/bv.f")).read_text().split()
    return [f for f in flist if not f.startswith("+") and not f.startswith("rtl/common/")]


def test_for(unit):
    short = unit.removeprefix("bv_")
    for pattern in (f"dv/unit/{short}/test_*.py", f"dv/tests/test_{short}*.py", "dv/tests/test_top_random.py"):
        found = sorted(ROOT.glob(pattern))
        if found:
            return str(found[0].relative_to(ROOT))
    return f"dv/tests/test_{short}.py"


def draw(args):
    notes, rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for name in unit_files(args):
        for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or "\t" in code or SKIP.search(code) or (name, str(number)) in taken:
                continue
            # a line that only loads a constant is a reset or default value
            bounds = span(code)
            if bounds is None or not re.search(r"\b[a-z_]\w*", LITERAL.sub(" ", code[bounds[0]:bounds[1]])):
                continue
            if any(mutate(code, op, 0) for op in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                candidates.append(f"{kind}\t{name}\t{number}")
    order = subprocess.run(["bash", "-c", SHUF, args.seed], input="\n".join(candidates) + "\n",
                           capture_output=True, text=True, check=True).stdout.split("\n")
    quota = {"control": args.count // 2, "data": args.count - args.count // 2}
    added = []
    for entry in filter(None, order):
        kind, name, number = entry.split("\t")
        if quota[kind] == 0:
            continue
        quota[kind] -= 1
        index = len(rows) + len(added)
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0].rstrip()
        for step in range(len(OPERATORS)):
            new = mutate(code, OPERATORS[(index + step) % len(OPERATORS)], index)
            if new:
                break
        stem = Path(name).stem
        unit = next((u for u in UNITS if stem == u or stem.startswith(u + "_")), stem)
        added.append({"id": f"m{index + 1:03d}", "unit": unit, "file": name, "line": number,
                      "old": code.strip(), "new": new.strip(), "test": test_for(unit)})
    notes.append(f"# draw {len(notes)}: {len(added)} rows, half of them control logic, from {len(candidates)} lines, "
                 f"seed {args.seed}, order from {SHUF.replace('$0', args.seed)}")
    write_table(args.table, notes, rows + added)
    print(f"mutants: {len(added)} rows added to {args.table}")


def pytest(copy, test, timeout, log):
    started = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", test],
                                cwd=copy, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    return code, time.monotonic() - started


def copy_design(dest):
    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(ROOT, dest, ignore=shutil.ignore_patterns(
        "build", ".git", "sim_build", "__pycache__", ".pytest_cache", "*.vcd", "*.fst"))


def run_one(row, baseline, args):
    copy = ROOT / "build/mutants" / row["id"]
    copy_design(copy)
    source = copy / row["file"]
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    # a line that has moved is found by its text, as long as the text is unique
    codes = [text.split("//")[0].strip() for text in lines]
    index = int(row["line"]) - 1
    if index >= len(codes) or codes[index] != row["old"]:
        if codes.count(row["old"]) != 1:
            return "gone", 0.0
        index = codes.index(row["old"])
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))
    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "--top-module", os.environ.get("BV_TOP", "bv_top"),
                            "-f", os.environ.get("BV_FLIST", "rtl/bv.f")],
                           cwd=copy, capture_output=True, text=True)
    (copy / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode:
        return "nobuild", 0.0
    if baseline[row["test"]] != 0:
        return "baseline failed", 0.0
    code, seconds = pytest(copy, row["test"], args.timeout, copy / "test.log")
    return {None: "timeout", 0: "survived", 1: "killed"}.get(code, "error"), seconds


def run(args):
    notes, rows = read_table(args.table)
    rows = [row for row in rows if not args.units or row["unit"] in args.units]
    if not rows:
        sys.exit("mutants: no rows to run")
    tests = sorted({row["test"] for row in rows})
    with ThreadPoolExecutor(args.jobs) as pool:
        def base(entry):
            number, test = entry
            copy = ROOT / f"build/mutants/base{number}"
            copy_design(copy)
            return pytest(copy, test, args.timeout, copy / "test.log")[0]
        baseline = dict(zip(tests, pool.map(base, enumerate(tests))))
        results = list(pool.map(lambda row: run_one(row, baseline, args), rows))
    report = ["id\tstatus\tseconds\ttest"]
    for row, (status, seconds) in zip(rows, results):
        report.append(f"{row['id']}\t{status}\t{seconds:.0f}\t{row['test']}")
    (ROOT / "build/mutants/results.tsv").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    killed = sum(status == "killed" for status, _ in results)
    print(f"mutants: {killed} of {len(rows)} killed")
    if args.prune:
        gone = {row["id"] for row, (status, _) in zip(rows, results) if status in ("gone", "nobuild")}
        _, every = read_table(args.table)
        write_table(args.table, notes, [row for row in every if row["id"] not in gone])
        print(f"mutants: {len(gone)} rows pruned")
    sys.exit(killed != len(rows))


parser = argparse.ArgumentParser()
parser.add_argument("--table", type=Path, default=TABLE)
commands = parser.add_subparsers(dest="command", required=True)
draw_parser = commands.add_parser("draw")
draw_parser.add_argument("--count", type=int, default=30)
draw_parser.add_argument("--seed", default=SEED)
draw_parser.add_argument("--files", nargs="*")
run_parser = commands.add_parser("run")
run_parser.add_argument("--jobs", type=int, default=2)
run_parser.add_argument("--timeout", type=int, default=900)
run_parser.add_argument("--units", nargs="*")
run_parser.add_argument("--prune", action="store_true")
arguments = parser.parse_args()
if arguments.command == "draw":
    draw(arguments)
else:
    run(arguments)
