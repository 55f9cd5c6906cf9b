#!/usr/bin/env python3
import functools
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DATA = Path(os.environ.get("BV_COVERAGE_ROOT", ROOT / "build" / "coverage"))
MERGED = "merged.dat"
PLAN_SECTION = "Cover points"
HOOK = ROOT / "dv" / "tb" / "bv_cov_zero.sv"
TARGETS = (("line", "lines", 90.0), ("branch", "branches", 90.0))
BUILDS = ("default", "min", "max")

# cover points of the hook that zeroes every count at the first reset release
BEFORE_RELEASE = "c_count_before_release"
AFTER_RELEASE = "c_count_after_release"

FIGURE = re.compile(r"(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\)")


class CoverageError(Exception):
    pass


class Block:
    """One top level with its own data, plan, checkers, exclusions and report."""

    def __init__(self, name, top, data, out, plan, checkers, exclusions, sources, modules, build_column):
        self.name = name
        self.top = top
        self.data = data
        self.out = out
        self.plan = plan
        self.checkers = checkers
        self.exclusions = exclusions
        self.sources = sources
        self.modules = modules
        # the plan gives the builds that must hit each cover point
        self.build_column = build_column


def file_list(name):
    """Sources and headers of a file list of rtl/, nested lists included."""
    sys.path.insert(0, str(ROOT / "dv"))
    from tb import runner
    sources, includes, _ = runner.read_file_list(ROOT / "rtl" / name)
    headers = [path for folder in includes for path in sorted(Path(folder).glob("*.vh"))]
    return sources + headers


def engine():
    checkers = [ROOT / "dv" / "sva"]
    exclusions = ROOT / "dv" / "coverage.vlt"

    def sources():
        found = [path for folder in ("rtl", "dv/sva") for path in (ROOT / folder).rglob("*") if path.is_file()]
        return found + [HOOK, exclusions]

    def modules():
        return defined_modules((ROOT / "rtl").rglob("*.v"))

    return Block("bv_top", "bv_top", DATA / "top", DATA, ROOT / "doc" / "verification.rst", checkers,
                 exclusions, sources, modules, False)


def scheduler():
    checkers = [ROOT / "dv" / "bv_sched" / "sva", ROOT / "dv" / "sva" / "bv_fifo_checker.sv"]
    exclusions = ROOT / "dv" / "bv_sched" / "coverage.vlt"

    def sources():
        found = [path for folder in checkers for path in ([folder] if folder.is_file() else folder.glob("*.sv"))]
        return file_list("sched.f") + found + [HOOK, exclusions]

    def modules():
        return defined_modules(path for path in file_list("sched.f") if path.suffix == ".v")

    return Block("bv_sched", "bv_sched_top", DATA / "sched", DATA / "sched", ROOT / "doc" / "sched_verification.rst",
                 checkers, exclusions, sources, modules, True)


@functools.lru_cache(maxsize=None)
def tool_path():
    """verilator_coverage of the Verilator that built the models, since older ones lack --filter-type."""
    versions = {}
    for name in ("verilator", "verilator_coverage"):
        path = shutil.which(name)
        if not path:
            raise CoverageError("%s is not on PATH" % name)
        result = subprocess.run([path, "--version"], capture_output=True, text=True)
        versions[name] = (result.stdout.split() + ["", ""])[:2]
        if result.returncode != 0 or versions[name][0] != "Verilator":
            raise CoverageError("%s --version failed: %s" % (path, (result.stderr + result.stdout).strip()))
    if versions["verilator"] != versions["verilator_coverage"]:
        raise CoverageError("verilator_coverage is %s, but the models were built by %s" % (
            " ".join(versions["verilator_coverage"]), " ".join(versions["verilator"])))
    return shutil.which("verilator_coverage")


def run_tool(*args):
    command = [tool_path()] + [str(arg) for arg in args]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or any(tag in result.stdout + result.stderr for tag in ("%Error", "%Warning")):
        raise CoverageError("verilator_coverage %s failed:\n%s" % (
            " ".join(command[1:5]), (result.stderr + result.stdout).strip()[:2000]))
    return result.stdout


def read_report(text, where):
    """Sections of a verilator_coverage report, each a list of (name, {type: (hit, total)})."""
    sections = {}
    entries = None
    for line in text.splitlines():
        if not line.strip() or line.startswith("Note:"):
            continue
        indent = len(line) - len(line.lstrip())
        figure = FIGURE.fullmatch(line.strip())
        if not indent and line.endswith(":"):
            entries = sections.setdefault(line[:-1], [])
        elif entries is None:
            raise CoverageError("%s: line outside a section: %s" % (where, line))
        elif figure and indent == 2:
            if not entries or entries[-1][0]:
                entries.append(("", {}))
            entries[-1][1][figure.group(1)] = (int(figure.group(2)), int(figure.group(3)))
        elif figure and indent == 4 and entries:
            entries[-1][1][figure.group(1)] = (int(figure.group(2)), int(figure.group(3)))
        elif indent == 2 and not figure:
            entries.append((line.strip(), {}))
        else:
            raise CoverageError("%s: unparsed line: %s" % (where, line))
    # an empty report means that the filter matched nothing, which is never a pass
    if not sections:
        raise CoverageError("%s: verilator_coverage gave an empty report" % where)
    return sections


def summary(report, kind, where):
    """Hit and total points of one type from the summary of a report."""
    for name, figures in report.get("Coverage Summary", []):
        if kind in figures:
            hit, total = figures[kind]
            if not total:
                raise CoverageError("%s holds no %s points" % (where, kind))
            return hit, total
    raise CoverageError("%s gives no %s figure" % (where, kind))


def data_files(block):
    files = sorted(path for path in block.data.rglob("*.dat") if path.name != MERGED)
    if not files:
        raise CoverageError("no coverage data under %s, run make test first" % block.data)
    missing = [build for build in BUILDS if not any(build_of(block, path) == build for path in files)]
    if missing:
        raise CoverageError("no coverage data of build %s under %s, run make test first" % (
            ", ".join(missing), block.data))
    newest = max(block.sources(), key=lambda path: path.stat().st_mtime)
    stale = [path for path in files if path.stat().st_mtime < newest.stat().st_mtime]
    if stale:
        raise CoverageError("%d coverage files are older than %s, run make test again:\n  %s" % (
            len(stale), newest.relative_to(ROOT), "\n  ".join(str(path) for path in stale[:10])))
    return files


def leaf_figures(report):
    """User points of a hierarchy report by label, as (points hit, points)."""
    entries = report.get("Hierarchy Coverage Summary", [])
    names = [name for name, _ in entries]
    labels = {}
    for name, figures in entries:
        if "user" not in figures or any(other.startswith(name + ".") for other in names):
            continue
        # a label inside a generate block follows its scope after __DOT__
        label = name.rsplit(".", 1)[-1].rsplit("__DOT__", 1)[-1]
        hit, total = labels.get(label, (0, 0))
        labels[label] = (hit + figures["user"][0], total + figures["user"][1])
    return labels


def check_zeroed(path):
    """Failures of one data file whose counts were not zeroed at the first reset release."""
    labels = leaf_figures(read_report(run_tool("--filter-type", "user", "--report", "hier", path), path.name))
    failures = []
    if BEFORE_RELEASE not in labels or AFTER_RELEASE not in labels:
        return ["%s holds no cover point of %s, so its counts were not zeroed at reset" % (path, HOOK.name)]
    if labels[BEFORE_RELEASE][0]:
        failures.append("%s counts from before the first reset release" % path)
    if not labels[AFTER_RELEASE][0]:
        failures.append("%s holds no count after the first reset release" % path)
    return failures


def check_exclusions(exclusions):
    """Every exclusion of rtl/ in the configuration file must follow a comment that gives its reason."""
    if not exclusions.is_file():
        raise CoverageError("%s is missing" % exclusions.relative_to(ROOT))
    failures = []
    previous = ""
    for number, line in enumerate(exclusions.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("coverage_off") and "rtl/" in text and not previous.startswith("//"):
            failures.append("%s:%d excludes rtl/ code without a reason in a comment above it" % (
                exclusions.relative_to(ROOT), number))
        if text:
            previous = text
    return failures


def is_heading(lines, index):
    if index + 1 >= len(lines) or not lines[index].strip():
        return False
    underline = lines[index + 1].strip()
    return len(underline) >= len(lines[index].strip()) and len(set(underline)) == 1 and underline[0] in "=-~^"


def read_plan(block):
    """Cover points listed in the plan, as label and (checker, builds that must hit it)."""
    plan = block.plan
    if not plan.is_file():
        raise CoverageError("%s is missing" % plan.relative_to(ROOT))
    lines = plan.read_text().splitlines()
    starts = [index for index, text in enumerate(lines) if text.strip() == PLAN_SECTION and is_heading(lines, index)]
    if len(starts) != 1:
        raise CoverageError("%s needs exactly one section %r" % (plan.name, PLAN_SECTION))
    listed = {}
    index = starts[0] + 2
    while index < len(lines) and not is_heading(lines, index):
        row = re.match(r"\s*\* - (``\w+``(?:, ``\w+``)*)\s*$", lines[index])
        if row:
            checker = re.match(r"\s*- ``(\w+)``\s*$", lines[index + 1])
            if not checker:
                raise CoverageError("%s:%d: the row names no checker" % (plan.name, index + 2))
            builds = ()
            if block.build_column:
                cell = re.match(r"\s*- (all|\w+(?:, \w+)*)\s*$", lines[index + 2]) if index + 2 < len(lines) \
                    else None
                names = () if not cell else BUILDS if cell.group(1) == "all" else tuple(cell.group(1).split(", "))
                if not names or any(name not in BUILDS for name in names):
                    raise CoverageError("%s:%d: the row gives no builds, or a build other than %s" % (
                        plan.name, index + 3, ", ".join(BUILDS)))
                builds = names
            for label in re.findall(r"``(\w+)``", row.group(1)):
                listed[label] = (checker.group(1), builds)
        index += 1
    if not listed:
        raise CoverageError("section %r of %s lists no cover point" % (PLAN_SECTION, plan.name))
    return listed


def defined_labels(block):
    """Checker module of every labelled cover property of the block's checkers."""
    defined = {}
    paths = [path for folder in block.checkers for path in ([folder] if folder.suffix == ".sv" else
                                                            sorted(folder.glob("*.sv")))]
    for path in paths:
        text = path.read_text()
        modules = [(match.start(), match.group(1)) for match in re.finditer(r"^\s*module\s+(\w+)", text, re.M)]
        for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
            owners = [name for start, name in modules if start < match.start()]
            defined[match.group(1)] = owners[-1] if owners else ""
    return defined


def defined_modules(paths):
    modules = set()
    for path in paths:
        modules.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
    return modules


def outside_rtl(report, kind, modules):
    """Design units with points of one type that no file of rtl/ defines."""
    # a specialization of a parameterized module carries its parameters after a double underscore
    return sorted(name for name, figures in report.get("Design Unit Coverage Summary", [])
                  if kind in figures and name.split("__", 1)[0] not in modules)


def build_of(block, path):
    parts = path.relative_to(block.data).parts
    return parts[-2] if len(parts) > 1 else "."


def cover_hits(files, where):
    return leaf_figures(read_report(run_tool("--filter-type", "user", "--report", "hier", *files), where))


def report(block):
    failures = check_exclusions(block.exclusions)
    files = data_files(block)

    with ThreadPoolExecutor(max_workers=4) as pool:
        for found in pool.map(check_zeroed, files):
            failures += found

    block.out.mkdir(parents=True, exist_ok=True)
    merged = block.out / MERGED
    run_tool("--write", merged, *files)
    shutil.rmtree(block.out / "annotated", ignore_errors=True)
    run_tool("--annotate", block.out / "annotated", "--annotate-min", "1", merged)
    run_tool("--write-info", block.out / "coverage.info", merged)

    out = ["coverage of the RTL under %s from %d test runs, counted from the first reset release" % (
        block.top, len(files)), ""]
    details = []
    builds = sorted({build_of(block, path) for path in files})
    subsets = {build: [path for path in files if build_of(block, path) == build] for build in builds}
    modules = block.modules()
    out.append("%-10s %s" % ("", "".join("%22s" % build for build in builds + ["all builds"])))
    for kind, name, target in TARGETS:
        row = []
        for build in builds:
            hit, total = summary(read_report(run_tool("--filter-type", kind, "--report", "summary", *subsets[build]),
                                             build), kind, "the %s data of build %s" % (kind, build))
            row.append("%7d / %5d %5.1f%%" % (hit, total, 100.0 * hit / total))
        text = run_tool("--filter-type", kind, "--report", "summary,hier", merged)
        details += ["", text]
        merged_report = read_report(text, kind)
        hit, total = summary(merged_report, kind, "the merged %s data" % kind)
        for unit in outside_rtl(merged_report, kind, modules):
            failures.append("%s points of %s, which is not in the RTL of %s, count in the figures" % (
                kind, unit, block.name))
        row.append("%7d / %5d %5.1f%%" % (hit, total, 100.0 * hit / total))
        out.append("%-10s %s" % (name, "".join("%22s" % cell for cell in row)))
        if 100.0 * hit < target * total:
            failures.append("%s coverage %.1f%% is below %.0f%%" % (kind, 100.0 * hit / total, target))

    # cover points of the plan
    listed = read_plan(block)
    defined = defined_labels(block)
    text = run_tool("--filter-type", "user", "--report", "hier", merged)
    details += ["", text]
    covers = leaf_figures(read_report(text, "the merged user data"))
    per_build = {}
    if block.build_column:
        per_build = {build: cover_hits(subsets[build], "the user data of build %s" % build) for build in builds}
        out += ["", "cover points (points hit of the points in the data, per build and then merged; builds that "
                "must hit the point in brackets)"]
        out.append("  %-28s %-20s %s%14s" % ("", "", "".join("%10s" % build for build in builds), "all builds"))
    else:
        out += ["", "cover points (points hit of the points in the data, one per build and checker specialization)"]
    for label, (checker, required) in listed.items():
        if defined.get(label) != checker:
            failures.append("cover point %s of the plan is not a cover property of %s in the checkers of %s" % (
                label, checker, block.name))
        if label not in covers:
            failures.append("cover point %s of the plan is not in the coverage data" % label)
            out.append("  %-28s %-20s %s" % (label, checker, "absent"))
            continue
        if not block.build_column:
            out.append("  %-28s %-16s %5d / %d" % (label, checker, covers[label][0], covers[label][1]))
            if not covers[label][0]:
                failures.append("cover point %s was never hit" % label)
            continue
        cells = []
        for build in builds:
            hit, total = per_build[build].get(label, (0, 0))
            cell = "%d/%d" % (hit, total) if total else "absent"
            cells.append("%10s" % ("[%s]" % cell if build in required else cell))
            if build in required and not hit:
                failures.append("cover point %s was %s on build %s" % (
                    label, "never hit" if total else "absent from the data", build))
        out.append("  %-28s %-20s %s%14s" % (label, checker, "".join(cells),
                                              "%d/%d" % (covers[label][0], covers[label][1])))
    for label in sorted(set(covers) - set(listed) - {BEFORE_RELEASE, AFTER_RELEASE}):
        failures.append("cover point %s is not listed in the plan" % label)
        out.append("  %-28s %-16s %5d / %d  not in the plan" % (label, "", covers[label][0], covers[label][1]))

    text = "\n".join(out)
    (block.out / "report.txt").write_text(text + "\n" + "\n".join(details) + "\n")
    print(text)
    print("\nfull report: %s, annotated sources (uncovered points marked %%00): %s" % (
        block.out / "report.txt", block.out / "annotated"))
    return failures


def main():
    if len(sys.argv) > 1:
        print("usage: %s (reads %s, or BV_COVERAGE_ROOT)" % (sys.argv[0], DATA), file=sys.stderr)
        return 2
    failures = []
    # a block that cannot be reported fails the run, and the other block is still reported
    for number, block in enumerate((engine(), scheduler())):
        if number:
            print()
        try:
            failures += ["%s: %s" % (block.name, failure) for failure in report(block)]
        except (CoverageError, OSError) as error:
            failures.append("%s: %s" % (block.name, error))
    for failure in failures:
        print("coverage: %s" % failure, file=sys.stderr)
    print("coverage: %s" % ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
