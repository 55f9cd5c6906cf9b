#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DATA = Path(os.environ.get("BV_COVERAGE_ROOT", ROOT / "build" / "coverage"))
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
PLAN = ROOT / "doc" / "verification.rst"
PLAN_SECTION = "Cover points"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
KINDS = ("line", "branch")
# cover points of the hook that zeroes every count at the first reset release
ZERO_HOOK = "bv_cov_zero"
BEFORE_RELEASE = "c_count_before_release"
AFTER_RELEASE = "c_count_after_release"


class CoverageError(Exception):
    pass


def parse_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise CoverageError("%s:%d: unparsable line: %s" % (path, number, text[:120]))
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise CoverageError("%s:%d: unparsable field %r" % (path, number, item))
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverageError("%s:%d: point without %s" % (path, number, key))
        points.append((fields, int(match.group(2))))
    if not points:
        raise CoverageError("%s holds no coverage points" % path)
    return points


def line_span(fields):
    """Source lines of a line point, from its S field."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_map():
    """Unit of each RTL file: its own file list, common/ or top."""
    units = {}
    for flist in sorted((ROOT / "rtl").glob("*.f")):
        if flist.name == "bv.f":
            continue
        for token in shlex.split(flist.read_text(), comments=True):
            if not token.startswith(("+", "-")):
                units.setdefault(token, flist.stem)
    return units


def unit_of(path, units):
    if path.startswith("rtl/common/"):
        return "common"
    return units.get(path, "top")


def read_waivers():
    if not WAIVERS.is_file():
        raise CoverageError("%s is missing" % WAIVERS.relative_to(ROOT))
    waivers = []
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        try:
            fields = shlex.split(text)
        except ValueError as error:
            raise CoverageError("%s:%d: %s" % (WAIVERS.name, number, error))
        if len(fields) < 4:
            raise CoverageError("%s:%d: needs a file, a kind, a source pattern and a reason" % (WAIVERS.name, number))
        kind, _, arm = fields[1].partition(":")
        if kind not in KINDS or (arm and kind != "branch"):
            raise CoverageError("%s:%d: kind must be line, branch or branch:<arm>" % (WAIVERS.name, number))
        if not (ROOT / fields[0]).is_file():
            raise CoverageError("%s:%d: %s does not exist" % (WAIVERS.name, number, fields[0]))
        waivers.append({
            "where": "%s:%d" % (WAIVERS.name, number),
            "file": fields[0],
            "kind": kind,
            "arm": arm,
            "pattern": fields[2],
            "reason": " ".join(fields[3:]),
            "matched": 0,
            "missed": 0,
        })
    return waivers


def is_heading(lines, index):
    if index + 1 >= len(lines) or not lines[index].strip():
        return False
    underline = lines[index + 1].strip()
    return len(underline) >= len(lines[index].strip()) and len(set(underline)) == 1 and underline[0] in "=-~^"


def read_plan():
    """Cover points listed in the plan, as checker and label."""
    if not PLAN.is_file():
        raise CoverageError("%s is missing" % PLAN.relative_to(ROOT))
    lines = PLAN.read_text().splitlines()
    starts = [index for index, text in enumerate(lines) if text.strip() == PLAN_SECTION and is_heading(lines, index)]
    if len(starts) != 1:
        raise CoverageError("%s needs exactly one section %r" % (PLAN.name, PLAN_SECTION))
    listed = []
    index = starts[0] + 2
    while index < len(lines) and not is_heading(lines, index):
        row = re.match(r"\s*\* - (``\w+``(?:, ``\w+``)*)\s*$", lines[index])
        if row:
            checker = re.match(r"\s*- ``(\w+)``\s*$", lines[index + 1])
            if not checker:
                raise CoverageError("%s:%d: the row names no checker" % (PLAN.name, index + 2))
            listed += [(checker.group(1), label) for label in re.findall(r"``(\w+)``", row.group(1))]
        index += 1
    if not listed:
        raise CoverageError("section %r of %s lists no cover point" % (PLAN_SECTION, PLAN.name))
    return listed


def check_zeroed(path, points):
    """Failures of one data file whose counts were not zeroed at the first reset release."""
    counts = {}
    for fields, count in points:
        if fields["t"] == "user" and fields.get("page", "").split("/", 1)[-1] == ZERO_HOOK:
            counts[fields.get("o", "")] = counts.get(fields.get("o", ""), 0) + count
    if set(counts) != {BEFORE_RELEASE, AFTER_RELEASE}:
        return ["%s holds no cover points of %s, so its counts were not zeroed at reset" % (path, ZERO_HOOK)]
    failures = []
    if counts[BEFORE_RELEASE]:
        failures.append("%s counts from before the first reset release" % path)
    if not counts[AFTER_RELEASE]:
        failures.append("%s holds no count after the first reset release" % path)
    return failures


def newest_source():
    newest = None
    for folder in ("rtl", "dv/sva", "dv/tb/bv_cov_zero.sv"):
        for path in [ROOT / folder] + list((ROOT / folder).rglob("*")):
            if path.is_file() and (newest is None or path.stat().st_mtime > newest.stat().st_mtime):
                newest = path
    return newest


def merge(files):
    tool = shutil.which("verilator_coverage")
    if not tool:
        raise CoverageError("verilator_coverage is not on PATH")
    merged = DATA / "merged.dat"
    commands = [
        [tool, "--write", str(merged)] + [str(path) for path in files],
        [tool, "--annotate", str(DATA / "annotated"), "--annotate-min", "1", str(merged)],
        [tool, "--write-info", str(DATA / "coverage.info"), str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CoverageError("%s failed:\n%s" % (" ".join(command[:2]), result.stderr.strip()))
    return merged


def source_text(path, cache):
    if path not in cache:
        cache[path] = (ROOT / path).read_text(errors="replace").splitlines()
    return cache[path]


def matches(waiver, path, text):
    """Whole trimmed source line against the pattern, in which only * is special."""
    pattern = ".*".join(re.escape(part) for part in waiver["pattern"].split("*"))
    return path == waiver["file"] and re.fullmatch(pattern, text.strip()) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    failures = []
    files = sorted(DATA.rglob("*.dat"))
    files = [path for path in files if path.name != "merged.dat"]
    if not files:
        raise CoverageError("no coverage data under %s, run make test first" % DATA.relative_to(ROOT))
    newest = newest_source()
    stale = [path for path in files if path.stat().st_mtime < newest.stat().st_mtime]
    if stale:
        raise CoverageError("%d coverage files are older than %s, run make test again:\n  %s" % (
            len(stale), newest.relative_to(ROOT), "\n  ".join(str(path.relative_to(ROOT)) for path in stale[:10])))
    for path in files:
        failures += check_zeroed(path, parse_points(path))
    points = parse_points(merge(files))

    waivers = read_waivers()
    listed = read_plan()
    units = unit_map()
    cache = {}

    # lines and branch arms of rtl/, merged over builds and instances
    line_hits = defaultdict(int)
    arm_hits = defaultdict(int)
    covers = defaultdict(dict)
    unnamed = set()
    for fields, count in points:
        source = Path(fields["f"])
        try:
            path = source.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            if "/rtl/" in fields["f"] or "/dv/sva/" in fields["f"]:
                raise CoverageError("coverage data names %s, outside this tree" % fields["f"])
            continue
        kind = fields["t"]
        if path.startswith("rtl/") and kind == "line":
            for line in line_span(fields):
                line_hits[(path, line)] += count
            if fields.get("o", "block") != "block":
                arm_hits[(path, int(fields["l"]), fields.get("n", ""), fields["o"])] += count
        elif path.startswith("rtl/") and kind == "branch":
            arm_hits[(path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count
        elif path.startswith("dv/sva/") and kind in ("user", "covergroup"):
            # parameterized copies of a module carry a suffix after a double underscore
            checker = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            label = fields.get("o", "") if kind == "user" else fields.get("h", "")
            if kind == "user" and label == "cover":
                unnamed.add("%s:%s" % (path, fields["l"]))
                continue
            instances = covers[(checker, label)]
            instances[fields.get("h", "")] = instances.get(fields.get("h", ""), 0) + count

    for place in sorted(unnamed):
        failures.append("cover property without a label at %s, give it one so the plan can name it" % place)

    # exclusions
    excluded_lines = set()
    for key in line_hits:
        path, line = key
        for waiver in waivers:
            if waiver["kind"] == "line" and matches(waiver, path, source_text(path, cache)[line - 1]):
                excluded_lines.add(key)
                waiver["matched" if line_hits[key] == 0 else "missed"] += 1
    excluded_arms = set()
    for key in arm_hits:
        path, line, _, arm = key
        for waiver in waivers:
            if waiver["kind"] == "branch" and waiver["arm"] in ("", arm) and \
                    matches(waiver, path, source_text(path, cache)[line - 1]):
                excluded_arms.add(key)
                waiver["matched" if arm_hits[key] == 0 else "missed"] += 1
    for waiver in waivers:
        if not waiver["matched"] and not waiver["missed"]:
            failures.append("%s matches no %s point of %s" % (waiver["where"], waiver["kind"], waiver["file"]))

    # figures per unit
    table = defaultdict(lambda: [0, 0, 0, 0])
    for key, count in line_hits.items():
        if key not in excluded_lines:
            row = table[unit_of(key[0], units)]
            row[1] += 1
            row[0] += count > 0
    for key, count in arm_hits.items():
        if key not in excluded_arms:
            row = table[unit_of(key[0], units)]
            row[3] += 1
            row[2] += count > 0
    total = [sum(row[index] for row in table.values()) for index in range(4)]
    out = []
    out.append("coverage of rtl/ from %d test runs" % len(files))
    out.append("")
    out.append("%-8s %15s %8s %15s %8s" % ("unit", "lines", "", "branches", ""))
    for unit in sorted(table):
        row = table[unit]
        out.append("%-8s %7d / %5d %7.1f%% %7d / %5d %7.1f%%" % (
            unit, row[0], row[1], percent(row[0], row[1]), row[2], row[3], percent(row[2], row[3])))
    out.append("%-8s %7d / %5d %7.1f%% %7d / %5d %7.1f%%" % (
        "total", total[0], total[1], percent(total[0], total[1]), total[2], total[3], percent(total[2], total[3])))
    if percent(total[0], total[1]) < LINE_TARGET:
        failures.append("line coverage %.1f%% is below %.0f%%" % (percent(total[0], total[1]), LINE_TARGET))
    if percent(total[2], total[3]) < BRANCH_TARGET:
        failures.append("branch coverage %.1f%% is below %.0f%%" % (percent(total[2], total[3]), BRANCH_TARGET))

    raw_lines = sum(1 for count in line_hits.values() if count), len(line_hits)
    raw_arms = sum(1 for count in arm_hits.values() if count), len(arm_hits)
    out.append("%-8s %7d / %5d %7.1f%% %7d / %5d %7.1f%%" % (
        "no excl.", raw_lines[0], raw_lines[1], percent(*raw_lines), raw_arms[0], raw_arms[1], percent(*raw_arms)))

    out.append("")
    out.append("exclusions (uncovered points excluded, covered points matched)")
    for waiver in waivers:
        out.append("  %s: %s %s, %d uncovered, %d covered" % (
            waiver["where"], waiver["file"], waiver["kind"] + (":" + waiver["arm"] if waiver["arm"] else ""),
            waiver["matched"], waiver["missed"]))

    # cover points of the plan
    out.append("")
    out.append("cover points (hits, and instances hit of those bound)")
    for key in listed:
        if key not in covers:
            failures.append("cover point %s.%s of the plan is not in the coverage data" % key)
            out.append("  %-16s %-28s %s" % (key[0], key[1], "absent"))
            continue
        hits = sum(covers[key].values())
        reached = sum(1 for count in covers[key].values() if count)
        out.append("  %-16s %-28s %10d  %d/%d" % (key[0], key[1], hits, reached, len(covers[key])))
        if hits == 0:
            failures.append("cover point %s.%s was never hit" % key)
    for key in sorted(set(covers) - set(listed)):
        failures.append("cover point %s.%s is not listed in the plan" % key)
        out.append("  %-16s %-28s %10d  not in the plan" % (key[0], key[1], sum(covers[key].values())))

    # uncovered code for test writers
    detail = ["", "uncovered lines"]
    for path, line in sorted(key for key, count in line_hits.items() if count == 0 and key not in excluded_lines):
        detail.append("  %s:%d: %s" % (path, line, source_text(path, cache)[line - 1].strip()))
    detail += ["", "uncovered branch arms"]
    for path, line, _, arm in sorted(key for key, count in arm_hits.items() if count == 0 and key not in excluded_arms):
        detail.append("  %s:%d %s: %s" % (path, line, arm, source_text(path, cache)[line - 1].strip()))

    text = "\n".join(out)
    (DATA / "report.txt").write_text(text + "\n" + "\n".join(detail) + "\n")
    print(text)
    if args.uncovered:
        print("\n".join(detail))
    print("\nfull report: %s, annotated sources: %s" % (
        (DATA / "report.txt").relative_to(ROOT), (DATA / "annotated").relative_to(ROOT)))
    return failures


def main():
    parser = argparse.ArgumentParser(description="merge the coverage of make test and check it")
    parser.add_argument("--uncovered", action="store_true", help="also print every uncovered line and branch arm")
    args = parser.parse_args()
    try:
        failures = report(args)
    except (CoverageError, OSError) as error:
        print("coverage: %s" % error, file=sys.stderr)
        return 1
    for failure in failures:
        print("coverage: %s" % failure, file=sys.stderr)
    print("coverage: %s" % ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
