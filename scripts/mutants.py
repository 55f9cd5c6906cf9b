#!/usr/bin/env python3
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "state", "reason"]
NOTE = ("# Deliberate test bugs, not design faults. scripts/mutants.py applies each row to a copy of the design "
        "under build/mutants/ and runs the named test there. The sources are never changed.")
SEED = "belvedere-tm"
TARGET = 30
WAIVER_LIMIT = 2
SHUF = 'shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$0" -nosalt </dev/zero 2>/dev/null)'
UNITS = ["bv_commit", "bv_adm", "bv_acct", "bv_csr", "bv_top", "bv_pfc", "bv_ecn", "bv_stat", "bv_pwr"]
SCHED_UNITS = ["bv_sched_top", "bv_sched_csr", "bv_sched_backlog", "bv_sched_shaper", "bv_sched_pause", "bv_sched_arb"]
# the arbiter's leaf modules are drawn and counted as the arbiter
SCHED_LEAVES = {"bv_sched_deficit": "bv_sched_arb", "bv_sched_encode": "bv_sched_arb",
                "bv_sched_pick": "bv_sched_arb", "bv_sched_rr": "bv_sched_arb"}

# each block draws its own TARGET rows into the one table, with draw notes of its own
BLOCKS = {
    "engine": {"flist": "rtl/bv.f", "units": UNITS, "leaves": {}, "note": "# draw "},
    "sched": {"flist": "rtl/sched.f", "units": SCHED_UNITS, "leaves": SCHED_LEAVES, "note": "# sched draw "},
}
OPERATORS = ["eq_ne", "lt_le", "and_or", "add_sub", "invert_cond", "stuck_enable", "off_by_one"]

# states of a row: the first three stand, the last two have left the table
STANDING = ("stands", "waived", "equivalent")
LEFT = ("gone", "nobuild")

ENABLE = re.compile(r"\b[a-z]\w*?(?:_en|_enable|_valid|_ready|_we|_wr|_rd|_load|_take|_push|_pop)(?:_s\d+)?\b(\s*\[[^\]]*\])?")
CONTROL = re.compile(r"\b(?:if|case)\s*\(|\?|\b\w*(?:valid|ready|_en|enable|state|sel|xoff|pending|commit|busy)\w*\b")
SKIP = re.compile(r"^\s*(?:input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|"
                  r"function|task|for\b|always\b|initial\b|`|\.[A-Z]|\w+\s*,?\s*$)|\brst\w*\b")
LITERAL = re.compile(r"(?<![\w'])(\d+)?'([sS]?)([bdhoBDHO])([0-9a-fA-F_]+)\b|(?<![\w'.$])(\d+)(?![\w'.])")

# suggested tests of a new row, replaced by the killing test once it is known
SUGGESTED = {
    "bv_adm": "dv/unit/commit/test_commit.py::test_commit[min-reset_under_traffic]",
    "bv_acct": "dv/unit/commit/test_commit.py::test_commit[min-reset_under_traffic]",
    "bv_commit": "dv/unit/commit/test_commit.py::test_commit[min-reset_under_traffic]",
    "bv_csr": "dv/tests/test_top_apb.py::test_apb_map[min-602]",
}
SUGGESTED_OTHER = "dv/tests/test_top_random.py::test_random_lossy[min-102]"
SUGGESTED_SCHED = "dv/bv_sched/tests/test_sched_random.py::test_random[min-5102]"

# testbenches: test folder, build folder and executable per build name
BENCHES = {
    "top": ("dv/tests/", "build/sim/{build}", "bv_top"),
    "commit": ("dv/unit/commit/", "build/unit_commit/{build}", "bv_commit"),
    "sched": ("dv/bv_sched/tests/", "build/sim_sched/{build}", "bv_sched_top"),
}
BUILD_NAMES = ("default", "min", "max")

# prints the Verilator lint command of one testbench build, run inside a copy. The
# testbench's own build function is called with cocotb's runner replaced by one that
# records its arguments, so the lint sees what the test build would compile.
PROBE = r"""
import json
import sys
from pathlib import Path
import cocotb_tools.runner

bench, build = sys.argv[1:]
sys.path[:0] = ["dv", "dv/tests", "dv/unit/commit"]
seen = {}


class Recorder:
    def build(self, **options):
        seen.update(options)
        Path(options["build_dir"]).mkdir(parents=True, exist_ok=True)


cocotb_tools.runner.get_runner = lambda name: Recorder()
if bench == "top":
    from tb import runner as tb
elif bench == "sched":
    sys.path[:0] = ["dv/bv_sched"]
    import sched_runner as tb
else:
    import test_commit as tb
tb.build(build)
for stamp in Path("build").glob("**/build.stamp"):
    stamp.unlink()
if not seen:
    sys.exit("the build function of %s did not reach the runner" % bench)
command = ["verilator", "--lint-only", "--top-module", seen["hdl_toplevel"], "--vpi", "--public-flat-rw"]
command += [str(arg) for arg in seen.get("build_args", [])]
if seen.get("timescale"):
    command += ["--timescale", "%s/%s" % tuple(seen["timescale"])]
command += ["-D%s=%s" % item for item in (seen.get("defines") or {}).items()]
command += ["-I%s" % path for path in seen.get("includes") or []]
command += ["-G%s=%s" % item for item in (seen.get("parameters") or {}).items()]
command += [str(path) for path in seen["sources"]]
print(json.dumps(command))
"""


# drawing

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


def kind_of(code):
    return "control" if CONTROL.search(code) else "data"


def read_table(path):
    notes, rows = [], []
    for text in path.read_text().splitlines() if path.exists() else []:
        if text.startswith("#"):
            notes.append(text)
        elif text.strip() and text.split("\t")[0] != "id":
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: unparsed row in {path}: {text}")
            row = dict(zip(COLUMNS, fields))
            if row["state"] not in STANDING + LEFT:
                sys.exit(f"mutants: unknown state {row['state']} in row {row['id']}")
            if row["state"] not in ("stands", "equivalent") and not row["reason"].strip():
                sys.exit(f"mutants: row {row['id']} is {row['state']} without a reason")
            rows.append(row)
    return notes or [NOTE], rows


def write_table(path, notes, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = notes + ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def block_of(unit):
    """sched for a unit of the scheduler, engine for every other"""
    return "sched" if unit in SCHED_UNITS else "engine"


def unit_of(name, block):
    stem = Path(name).stem
    stem = BLOCKS[block]["leaves"].get(stem, stem)
    return next((u for u in BLOCKS[block]["units"] if stem == u or stem.startswith(u + "_")), stem)


def unit_files(args):
    if args.files:
        return args.files
    flist = BLOCKS[args.block]["flist"]
    if args.block == "engine":
        flist = os.environ.get("BV_FLIST", flist)
    flist = (ROOT / flist).read_text().split()
    return [f for f in flist if not f.startswith("+") and not f.startswith("rtl/common/")]


def code_of(text):
    return text.split("//")[0].rstrip()


def draw(args):
    notes, rows = read_table(args.table)
    standing = [row for row in rows if row["state"] in STANDING and block_of(row["unit"]) == args.block]
    taken = {(row["file"], row["old"]) for row in rows}
    need = {"control": TARGET // 2, "data": TARGET - TARGET // 2}
    for row in standing:
        need[kind_of(row["old"])] -= 1
    quota = {kind: max(count, 0) for kind, count in need.items()}
    if args.count is not None:
        quota = {"control": args.count // 2, "data": args.count - args.count // 2}
    if not sum(quota.values()):
        print(f"mutants: {len(standing)} rows stand, nothing to draw")
        return
    candidates = []
    files = unit_files(args)
    stray = [name for name in files if unit_of(name, args.block) not in BLOCKS[args.block]["units"]]
    if stray and args.block == "sched":
        sys.exit(f"mutants: no unit of {args.block} for {', '.join(stray)}")
    for name in files:
        for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
            code = code_of(text)
            if not code.strip() or "\t" in code or SKIP.search(code) or (name, code.strip()) in taken:
                continue
            # a line that only loads a constant is a reset or default value
            bounds = span(code)
            if bounds is None or not re.search(r"\b[a-z_]\w*", LITERAL.sub(" ", code[bounds[0]:bounds[1]])):
                continue
            if any(mutate(code, op, 0) for op in OPERATORS):
                candidates.append(f"{kind_of(code)}\t{name}\t{number}")
    order = subprocess.run(["bash", "-c", SHUF, args.seed], input="\n".join(candidates) + "\n",
                           capture_output=True, text=True, check=True).stdout.split("\n")
    wanted = dict(quota)
    added = []
    for entry in filter(None, order):
        kind, name, number = entry.split("\t")
        if quota[kind] == 0:
            continue
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        code = code_of(text)
        if (name, code.strip()) in taken:
            continue
        taken.add((name, code.strip()))
        quota[kind] -= 1
        index = len(rows) + len(added)
        for step in range(len(OPERATORS)):
            new = mutate(code, OPERATORS[(index + step) % len(OPERATORS)], index)
            if new:
                break
        unit = unit_of(name, args.block)
        test = SUGGESTED_SCHED if args.block == "sched" else SUGGESTED.get(unit, SUGGESTED_OTHER)
        added.append({"id": f"m{index + 1:03d}", "unit": unit, "file": name, "line": number,
                      "old": code.strip(), "new": new.strip(), "test": test, "state": "stands", "reason": ""})
    note = BLOCKS[args.block]["note"]
    number = sum(text.startswith(note) for text in notes) + 1
    notes.append(f"{note}{number}: {len(added)} rows ({wanted['control']} control, {wanted['data']} data) "
                 f"from {len(candidates)} lines, seed {args.seed}, order from {SHUF.replace('$0', args.seed)}")
    write_table(args.table, notes, rows + added)
    print(f"mutants: {len(added)} rows added to {args.table}")


# finding and applying a row

def locate(lines, row):
    """index of the line that holds the old text, the nearest to the recorded line"""
    hits = [index for index, text in enumerate(lines) if code_of(text).strip() == row["old"]]
    if not hits:
        return None
    recorded = int(row["line"]) - 1
    return min(hits, key=lambda index: (abs(index - recorded), index))


def apply_plain(copy, row):
    """write the mutated line into the copy, or return None when the old text is gone"""
    source = copy / row["file"]
    if not source.exists():
        return None
    lines = source.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))
    return index + 1


# mutant schema: every row of one copy behind a selector set by +bv_mutant=<n>

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+ | \d[\d_]*)
  | (?P<name>[A-Za-z_$`][\w$]*)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|~&|~\||~\^|\^~|\+:|-:|\S)
""", re.X)
OPEN, CLOSE = "([{", ")]}"
KEYWORDS = {"assign", "begin", "end", "if", "else", "case", "casez", "casex", "endcase", "default", "wire", "reg",
            "integer", "localparam", "parameter", "always", "initial", "for", "module", "endmodule", "function",
            "endfunction", "generate", "endgenerate", "input", "output", "inout", "genvar", "posedge", "negedge"}
STOPS = {",", ";", "?", ":", "=", "@", "#"}
SELECT = "bv_mutant_sel"


def blank_comments(text):
    """the text with comments turned into spaces, offsets and newlines kept"""
    out, pos = list(text), 0
    while pos < len(text):
        if text[pos] == '"':
            end = pos + 1
            while end < len(text) and text[end] != '"':
                end += 2 if text[end] == "\\" else 1
            pos = end + 1
        elif text.startswith("//", pos):
            end = text.find("\n", pos)
            end = len(text) if end < 0 else end
            out[pos:end] = " " * (end - pos)
            pos = end
        elif text.startswith("/*", pos):
            end = text.find("*/", pos + 2)
            end = len(text) if end < 0 else end + 2
            out[pos:end] = [c if c == "\n" else " " for c in text[pos:end]]
            pos = end
        else:
            pos += 1
    return "".join(out)


def tokens_of(text):
    return [(found.start(), found.end(), found.group()) for found in TOKEN.finditer(text)
            if found.lastgroup != "space"]


class Schema:
    """one source file with rows turned into selector-guarded expressions"""

    def __init__(self, text):
        self.text = text
        self.plain = blank_comments(text)
        self.tokens = tokens_of(self.plain)
        self.words = [token[2] for token in self.tokens]
        self.edits = []
        self.modules = set()
        self.match = {}
        stack = []
        for index, word in enumerate(self.words):
            if word in OPEN:
                stack.append(index)
            elif word in CLOSE and stack:
                begin = stack.pop()
                self.match[begin], self.match[index] = index, begin

    def token_at(self, offset):
        for index, (start, _, _) in enumerate(self.tokens):
            if start >= offset:
                return index
        return len(self.tokens)

    def assignment(self, index):
        """true when the <= at index is a nonblocking assignment and not a comparison"""
        at = index - 1
        while at >= 0 and self.words[at] == "]":
            at = self.match.get(at, 0) - 1
        if at >= 0 and self.words[at] == "}":
            at = self.match.get(at, 0) - 1
        elif at >= 0 and re.match(r"[A-Za-z_]", self.words[at]) and self.words[at] not in KEYWORDS:
            at -= 1
            while at >= 1 and self.words[at] == "." and re.match(r"[A-Za-z_]", self.words[at - 1]):
                at -= 2
        else:
            return False
        return at < 0 or self.words[at] in (";", "begin", "end", "else", ")", ":", "default")

    def operand(self, first, last):
        """the smallest whole operand around tokens first..last"""
        changed = True
        while changed:
            changed = False
            for index in range(first, last + 1):
                other = self.match.get(index)
                if other is None:
                    continue
                if other < first:
                    first, changed = other, True
                elif other > last:
                    last, changed = other, True
        at = first - 1
        while at >= 0:
            word = self.words[at]
            if word in CLOSE:
                at = self.match[at] - 1
            elif word in OPEN or word in STOPS or word in KEYWORDS or (word == "<=" and self.assignment(at)):
                break
            else:
                at -= 1
        first = at + 1
        at = last + 1
        while at < len(self.words):
            word = self.words[at]
            if word in OPEN:
                at = self.match[at] + 1
            elif word in CLOSE or word in STOPS or word in KEYWORDS or word == "<=":
                break
            else:
                at += 1
        return first, at - 1

    def add(self, line_index, row, number):
        """guard one row, or return why it cannot be guarded"""
        lines = self.text.splitlines(keepends=True)
        start = sum(len(text) for text in lines[:line_index])
        start += len(lines[line_index]) - len(lines[line_index].lstrip())
        old, new = tokens_of(row["old"]), tokens_of(row["new"])
        if [token[2] for token in old] != self.words[self.token_at(start):self.token_at(start) + len(old)]:
            return "line and old text disagree"
        head = 0
        while head < min(len(old), len(new)) and old[head][2] == new[head][2]:
            head += 1
        tail = 0
        while tail < min(len(old), len(new)) - head and old[-1 - tail][2] == new[-1 - tail][2]:
            tail += 1
        if head + tail == len(old):
            if tail:
                tail -= 1
            else:
                head -= 1
        base = self.token_at(start)
        first, last = self.operand(base + head, base + len(old) - tail - 1)
        inner = self.words[first:last + 1]
        depth = 0
        for word in inner:
            depth += (word in OPEN) - (word in CLOSE)
            if depth == 0 and (word in (",", ";", "=") or word in KEYWORDS):
                return "fault spans more than one expression"
        text_start, text_end = self.tokens[first][0], self.tokens[last][1]
        if "signed" in self.plain[text_start:text_end] or "signed" in self.plain[self.statement(first)]:
            return "signed operand"
        # the new operand is the old one with the changed tokens swapped, on one line
        cut_start = self.tokens[base + head][0] if head < len(old) else self.tokens[base + len(old) - 1][1]
        cut_end = self.tokens[base + len(old) - tail - 1][1] if len(old) - tail > 0 else cut_start
        new_middle = row["new"][new[head][0]:new[len(new) - tail - 1][1]] if len(new) - tail > head else ""
        new_text = " ".join((self.plain[text_start:cut_start] + new_middle + self.plain[cut_end:text_end]).split())
        old_text = self.text[text_start:text_end]
        if any(start < text_end and text_start < end for start, end, _ in self.edits):
            return "overlaps another row"
        guard = f"(({SELECT} == 16'd{number}) ? ({new_text}) : ({old_text}))"
        self.edits.append((text_start, text_end, guard))
        module = max((i for i in range(first) if self.words[i] == "module"), default=None)
        if module is None:
            return "no enclosing module"
        self.modules.add(module)
        return None

    def statement(self, index):
        """text range of the statement around token index, for the signedness check"""
        first = index
        while first > 0 and self.words[first - 1] not in (";", "begin", "end"):
            first -= 1
        last = index
        while last < len(self.words) - 1 and self.words[last] != ";":
            last += 1
        return slice(self.tokens[first][0], self.tokens[last][1])

    def render(self):
        edits = list(self.edits)
        for module in self.modules:
            at, depth = module + 1, 0
            while at < len(self.words) and not (self.words[at] == ";" and depth == 0):
                depth += (self.words[at] in OPEN) - (self.words[at] in CLOSE)
                at += 1
            offset = self.tokens[at][1]
            declare = (f" reg [15:0] {SELECT}; initial if (!$value$plusargs(\"bv_mutant=%d\", {SELECT})) "
                       f"{SELECT} = 16'd0;")
            edits.append((offset, offset, declare))
        text = self.text
        for start, end, replacement in sorted(edits, reverse=True):
            text = text[:start] + replacement + text[end:]
        return text


# running

def number_of(row):
    return int(re.sub(r"\D", "", row["id"]))


def bench_of(test):
    for name, (folder, _, _) in BENCHES.items():
        if test.startswith(folder):
            return name
    return None


def build_of(test):
    params = re.search(r"\[(.*)\]$", test)
    parts = set(params.group(1).split("-")) if params else set()
    found = [name for name in BUILD_NAMES if name in parts]
    return found[0] if found else "default"


def executable(copy, test):
    _, folder, name = BENCHES[bench_of(test)]
    return copy / folder.format(build=build_of(test)) / name


def copy_design(dest):
    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(ROOT, dest, ignore=shutil.ignore_patterns(
        "build", ".git", "sim_build", "__pycache__", ".pytest_cache", "*.vcd", "*.fst"))


def pytest(copy, test, timeout, log, mutant=None):
    env = dict(os.environ)
    env.pop("SIM_CMD_SUFFIX", None)
    env.pop("PYTEST_ADDOPTS", None)
    if mutant is not None:
        env["SIM_CMD_SUFFIX"] = f"+bv_mutant={mutant}"
    started = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen([sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", test],
                                cwd=copy, env=env, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    return code, time.monotonic() - started


def lint(copy, key, log, needs=None):
    """Verilator lint with the build arguments of a testbench build: True, False, None when it
    cannot run, or "outside" when the build leaves out the file needs"""
    probe = subprocess.run([sys.executable, "-c", PROBE, *key], cwd=copy, capture_output=True, text=True)
    if probe.returncode:
        Path(log).write_text(probe.stdout + probe.stderr)
        return None
    command = json.loads(probe.stdout)
    files = set()
    for item in command:
        path = Path(item)
        if path.suffix == ".v" and path.is_absolute() and path.is_relative_to(copy):
            files.add(str(path.relative_to(copy)))
    if needs is not None and needs not in files:
        Path(log).write_text(f"{needs} is not part of this build\n")
        return "outside"
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    Path(log).write_text(result.stdout + result.stderr)
    return result.returncode == 0


class Scheduler:
    """runs tasks on a fixed number of threads, in order, once their dependencies are done,
    and never two tasks with the same lock at once"""

    def __init__(self, jobs):
        self.jobs = jobs
        self.tasks = []
        self.done = {}
        self.held = set()
        self.cond = threading.Condition()

    def add(self, key, work, deps=(), lock=None):
        self.tasks.append((key, work, tuple(deps), lock))

    def _next(self):
        for position, (key, work, deps, lock) in enumerate(self.tasks):
            if all(dep in self.done for dep in deps) and lock not in self.held:
                del self.tasks[position]
                return key, work, deps, lock
        return None

    def _worker(self):
        while True:
            with self.cond:
                while True:
                    if not self.tasks:
                        return
                    task = self._next()
                    if task:
                        break
                    self.cond.wait()
                key, work, deps, lock = task
                if lock is not None:
                    self.held.add(lock)
                inputs = [self.done[dep] for dep in deps]
            try:
                result = work(*inputs)
            except Exception as error:
                print(f"mutants: {key} stopped with {type(error).__name__}: {error}", file=sys.stderr)
                result = ("error", 0.0)
            with self.cond:
                self.done[key] = result
                self.held.discard(lock)
                self.cond.notify_all()

    def run(self):
        threads = [threading.Thread(target=self._worker) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        return self.done


def eqy_proof(row, copy, timeout):
    """an equivalent row is run as its eqy proof, gold the design and gate the copy under mutant/"""
    folder = copy / "build" / "eqy"
    shutil.rmtree(folder, ignore_errors=True)
    folder.parent.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    try:
        result = subprocess.run(["eqy", "-f", "-d", str(folder), row["test"]], cwd=copy,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", time.monotonic() - started
    (copy / "eqy.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout and (folder / "PASS").exists()
    return ("proved" if passed else "not proved"), time.monotonic() - started


def run(args):
    notes, rows = read_table(args.table)
    waived = [row for row in rows if row["state"] == "waived"]
    if len(waived) > WAIVER_LIMIT:
        sys.exit(f"mutants: {len(waived)} rows are waived, at most {WAIVER_LIMIT} may be")
    standing = [row for row in rows if row["state"] in STANDING]
    selected = [row for row in standing if (not args.units or row["unit"] in args.units)
                and (not args.ids or row["id"] in args.ids)]
    if not selected:
        sys.exit("mutants: no rows to run")
    tests = {row["id"]: args.tests or [row["test"]] for row in selected}
    for row in selected:
        for test in tests[row["id"]]:
            if row["state"] != "equivalent" and bench_of(test) is None:
                sys.exit(f"mutants: row {row['id']} names a test outside the known testbenches: {test}")
    shutil.rmtree(WORK, ignore_errors=True)
    WORK.mkdir(parents=True)
    started = time.monotonic()

    # every row in its own copy, found by its old text and built as its tests build
    placed, builds_ok = {}, {}
    first = Scheduler(args.jobs)
    for row in selected:
        copy = WORK / row["id"]
        copy_design(copy)
        if row["state"] == "equivalent":
            mutant = copy / "mutant" / row["file"]
            mutant.parent.mkdir(parents=True, exist_ok=True)
            if (copy / row["file"]).exists():
                shutil.copy(copy / row["file"], mutant)
            placed[row["id"]] = apply_plain(copy / "mutant", row)
            # the proof reads the gate through this file list, which names the mutated copy
            listed = BLOCKS[block_of(row["unit"])]["flist"]
            flist = (copy / listed).read_text().split("\n")
            flist = [f"mutant/{line}" if line.strip() == row["file"] else line for line in flist]
            (copy / "mutant" / Path(listed).name).write_text("\n".join(flist))
            continue
        placed[row["id"]] = apply_plain(copy, row)
        if placed[row["id"]] is None:
            continue
        for key in dict.fromkeys((bench_of(test), build_of(test)) for test in tests[row["id"]]):
            first.add((row["id"],) + key, lint_task(copy, key, row["file"]))
    for (row_id, *key), result in first.run().items():
        builds_ok.setdefault(row_id, {})[tuple(key)] = result
    print(f"mutants: {len(first.done)} lint runs took {time.monotonic() - started:.0f} s")

    def runnable(row, test):
        return (placed[row["id"]] is not None and row["state"] != "equivalent"
                and builds_ok[row["id"]][(bench_of(test), build_of(test))] is True)

    # one schema copy holds every row that builds and can be guarded, the rest are built alone
    schema_copy = WORK / "schema"
    alone = {}
    guarded = [row for row in selected if any(runnable(row, test) for test in tests[row["id"]])]
    if args.alone:
        alone.update({row["id"]: "asked for" for row in guarded})
    needed = {(bench_of(test), build_of(test)) for row in guarded for test in tests[row["id"]] if runnable(row, test)}
    for attempt in range(2):
        copy_design(schema_copy)
        schemas = {}
        for row in guarded:
            if row["id"] in alone:
                continue
            schema = schemas.setdefault(row["file"], Schema((schema_copy / row["file"]).read_text()))
            why = schema.add(placed[row["id"]] - 1, row, number_of(row))
            if why:
                alone[row["id"]] = why
        for name, schema in schemas.items():
            (schema_copy / name).write_text(schema.render())
        blamed = set()
        for key in sorted(needed):
            log = WORK / f"schema.lint.{key[0]}.{key[1]}.log"
            if lint(schema_copy, key, log) is not True:
                text = log.read_text()
                for row in guarded:
                    if row["id"] not in alone and re.search(
                            rf"{re.escape(row['file'])}:{placed[row['id']]}:", text):
                        blamed.add(row["id"])
                if not blamed or attempt:
                    sys.exit(f"mutants: the schema copy does not build for {key}, see {log}")
        if not blamed:
            break
        alone.update({row_id: "the guarded copy does not build" for row_id in blamed})
    for row_id, why in sorted(alone.items()):
        print(f"mutants: {row_id} is built alone ({why})")

    # builds first, one baseline per build, then the other baselines and the rows
    second = Scheduler(args.jobs)
    builds = {}
    for row in guarded:
        if row["id"] not in alone:
            for test in filter(lambda test: runnable(row, test), tests[row["id"]]):
                builds.setdefault((bench_of(test), build_of(test)), []).append(test)
    for key, nodes in builds.items():
        second.add(("baseline", nodes[0]), baseline_task(schema_copy, nodes[0], args), lock=("test", nodes[0]))
    for key, nodes in builds.items():
        for test in list(dict.fromkeys(nodes))[1:]:
            second.add(("baseline", test), baseline_task(schema_copy, test, args), deps=[("baseline", nodes[0])],
                       lock=("test", test))
    for row in selected:
        if row["state"] == "equivalent" and placed[row["id"]] is not None:
            second.add(("row", row["id"], row["test"]), proof_task(row, WORK / row["id"], args))
    for row in guarded:
        for test in filter(lambda test: runnable(row, test), tests[row["id"]]):
            if row["id"] in alone:
                second.add(("row", row["id"], test), row_task(WORK / row["id"], test, None, args))
            else:
                second.add(("row", row["id"], test), row_task(schema_copy, test, number_of(row), args),
                           deps=[("baseline", test)], lock=("test", test))
    done = second.run()
    elapsed = time.monotonic() - started

    # report
    report = ["id\tunit\tkind\tstate\tstatus\tseconds\ttest"]
    failed = []
    for key, result in done.items():
        if key[0] == "baseline":
            report.append(f"baseline\t-\t-\t-\t{result[0]}\t{result[1]:.0f}\t{key[1]}")
            if result[0] != "passed":
                failed.append(f"baseline of {key[1]}: {result[0]}")
    outcome = {}
    for row in selected:
        results = []
        for test in tests[row["id"]] if row["state"] != "equivalent" else [row["test"]]:
            if placed[row["id"]] is None:
                status, seconds = "gone", 0.0
            elif row["state"] != "equivalent" and not runnable(row, test):
                ok = builds_ok[row["id"]][(bench_of(test), build_of(test))]
                status = {False: "nobuild", "outside": "not in the test's build"}.get(ok, "error")
                seconds = 0.0
            else:
                status, seconds = done.get(("row", row["id"], test), ("error", 0.0))
            results.append((status, seconds, test))
            report.append(f"{row['id']}\t{row['unit']}\t{kind_of(row['old'])}\t{row['state']}\t{status}\t"
                          f"{seconds:.0f}\t{test}")
        outcome[row["id"]] = results
        statuses = sorted({result[0] for result in results})
        if row["state"] == "stands" and "killed" not in statuses:
            failed.append(f"{row['id']}: {', '.join(statuses)}")
        if row["state"] == "waived" and not set(statuses) <= {"killed", "survived"}:
            failed.append(f"{row['id']} (waived): {', '.join(statuses)}")
        if row["state"] == "equivalent" and statuses != ["proved"]:
            failed.append(f"{row['id']} (equivalent): {', '.join(statuses)}")
    (WORK / "results.tsv").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    killed = sum(any(result[0] in ("killed", "proved") for result in outcome[row["id"]]) for row in selected)
    print(f"mutants: {killed} of {len(selected)} rows killed or proved, {len(standing)} rows stand, "
          f"{elapsed:.0f} s with {args.jobs} jobs")
    if not (args.units or args.ids or args.tests):
        for name in BLOCKS:
            count = sum(block_of(row["unit"]) == name for row in standing)
            if count != TARGET:
                failed.append(f"{count} rows of {name} stand instead of {TARGET}")
    if args.prune:
        prune(args.table, notes, rows, outcome)
    for line in failed:
        print(f"mutants: FAIL {line}")
    sys.exit(1 if failed else 0)


def lint_task(copy, key, needs):
    def work():
        return lint(copy, key, copy / f"lint.{key[0]}.{key[1]}.log", needs)
    return work


def baseline_task(copy, test, args):
    def work(*inputs):
        if any(result[0] != "passed" for result in inputs):
            return ("baseline failed", 0.0)
        code, seconds = pytest(copy, test, args.build_timeout, WORK / f"baseline.{safe(test)}.log")
        if code != 0 or not executable(copy, test).exists():
            return ("baseline failed", seconds)
        return ("passed", seconds)
    return work


def row_task(copy, test, mutant, args):
    def work(*inputs):
        if any(result[0] != "passed" for result in inputs):
            return ("baseline failed", 0.0)
        log = (copy / f"test.{safe(test)}.log") if mutant is None else WORK / f"m{mutant:03d}.{safe(test)}.log"
        built = executable(copy, test).exists()
        code, seconds = pytest(copy, test, args.timeout if built else args.build_timeout, log, mutant)
        if code is None:
            return ("timeout", seconds)
        if not executable(copy, test).exists():
            return ("nobuild", seconds)
        return ({0: "survived", 1: "killed"}.get(code, "error"), seconds)
    return work


def proof_task(row, copy, args):
    def work():
        return eqy_proof(row, copy, args.timeout)
    return work


def prune(path, notes, rows, outcome):
    """mark rows whose old text is gone or that do not build, with the reason"""
    count = 0
    for row in rows:
        statuses = {result[0] for result in outcome.get(row["id"], [])}
        if statuses == {"gone"}:
            row["state"], row["reason"] = "gone", f"the old text is no longer in {row['file']}"
        elif statuses == {"nobuild"}:
            row["state"], row["reason"] = "nobuild", "the mutated design does not build"
        else:
            continue
        count += 1
    write_table(path, notes, rows)
    print(f"mutants: {count} rows left the table")


def safe(test):
    return re.sub(r"[^\w.-]+", "_", test)


sys.stdout.reconfigure(line_buffering=True)
parser = argparse.ArgumentParser()
parser.add_argument("--table", type=Path, default=TABLE)
commands = parser.add_subparsers(dest="command", required=True)
draw_parser = commands.add_parser("draw")
draw_parser.add_argument("--count", type=int)
draw_parser.add_argument("--seed", default=SEED)
draw_parser.add_argument("--files", nargs="*")
draw_parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
run_parser = commands.add_parser("run")
run_parser.add_argument("--jobs", type=int, default=2)
run_parser.add_argument("--timeout", type=int, default=600)
run_parser.add_argument("--build-timeout", type=int, default=2400)
run_parser.add_argument("--units", nargs="*")
run_parser.add_argument("--ids", nargs="*")
run_parser.add_argument("--tests", nargs="*")
run_parser.add_argument("--alone", action="store_true")
run_parser.add_argument("--prune", action="store_true")
arguments = parser.parse_args()
if arguments.command == "draw":
    draw(arguments)
else:
    run(arguments)
