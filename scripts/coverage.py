#!/usr/bin/env python3
# Coverage figures per unit

import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

# Units are the rows of the README's units table, matched by source file, first match wins
UNITS = [
    ("Ring stop and message router", ["rtl/ring/*"]),
    ("Core port interface and response crossbar",
     ["rtl/cache/sp_core_*", "rtl/cache/sp_rsp_xbar.sv", "rtl/cache/sp_rsp_buffer.sv"]),
    ("Data array controller", ["rtl/cache/sp_data_array.sv"]),
    ("Writeback buffer and cache agent",
     ["rtl/cache/sp_wb_*", "rtl/cache/sp_cache_agent.sv", "rtl/cache/sp_victim_queue.sv"]),
    ("Coherence engine",
     ["rtl/cache/sp_coherence_engine.sv", "rtl/cache/sp_engine_*", "rtl/cache/sp_bank_engine_port.sv"]),
    ("Remote snoop handler and snoop responder",
     ["rtl/cache/sp_snoop_*", "rtl/cache/sp_bank_snoop.sv", "rtl/cache/sp_tag_pipe_snoop.sv"]),
    ("Flush walker", ["rtl/cache/sp_bank_flush.sv", "rtl/cache/sp_tag_pipe_flush.sv"]),
    ("Tag pipeline, directory, miss trackers, bank clock gate",
     ["rtl/cache/sp_bank*", "rtl/cache/sp_tag_pipe*", "rtl/cache/sp_miss_tracker*"]),
    ("Home agent, snoop filter and memory port", ["rtl/home/*"]),
    ("I/O coherence port", ["rtl/io/*"]),
    ("Registers", ["rtl/regs/*"]),
    ("Power manager", ["rtl/power/*"]),
    ("Library wrappers (no status row)", ["rtl/lib/*"]),
    ("Node top, package and interfaces (no status row)", ["rtl/top/*", "rtl/pkg/*", "rtl/if/*"]),
]

# Sources left out of the design figures, each with its reason
EXCLUDED = [
    ("rtl/sva/*", "bound checkers, not design logic"),
    ("rtl/lib/sp_ram_*", "RAM simulation models, replaced by SRAM macros in synthesis"),
    ("dv/*", "testbench code"),
    ("build/*", "generated testbench package"),
    ("*verilated_std.sv", "Verilator's own library"),
]

DESIGN_KINDS = ("line", "branch", "toggle")

# Verilator 5.052 never counts a case item or if arm whose statements end in return, although
# it counts the same arm when it assigns a variable, so such points are left out with this reason
RETURN_ARM_REASON = "case item or if arm that ends in return, which Verilator 5.052 never counts"


def matches(path, patterns):
    return any(fnmatch.fnmatch(path, p) for p in patterns)


def unit_of(path):
    for name, patterns in UNITS:
        if matches(path, patterns):
            return name
    return None


def statement_lines(ranges):
    """Expand a statement list such as 51,58-60 into line numbers."""
    lines = []
    for part in filter(None, ranges.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def ranges(missed):
    """Join uncovered source lines of one file into runs, branch arms stay single."""
    runs = []
    for path, line, kind, what in sorted(missed):
        if kind == "line" and runs and runs[-1][0] == path and runs[-1][3] == "line" and \
                runs[-1][2] == line - 1:
            runs[-1][2] = line
        else:
            runs.append([path, line, line, kind, what])
    return runs


source_cache = {}


def source_lines(path):
    if path not in source_cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as text:
                source_cache[path] = text.read().split("\n")
        except OSError:
            source_cache[path] = None
    return source_cache[path]


def return_arm(path, fields):
    """True for a case item or if arm whose last statement line holds a return."""
    kind, arm = fields.get("t"), fields.get("o", "")
    if not (kind == "branch" and arm in ("if", "else")) and \
            not (kind == "line" and arm in ("case", "if", "elsif", "else")):
        return False
    text = source_lines(path)
    lines = statement_lines(fields.get("S", "")) or [int(fields.get("l", "0"))]
    last = max(lines)
    return text is not None and 0 < last <= len(text) and \
        re.search(r"\breturn\b", text[last - 1]) is not None


def parse(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            body, _, count = text.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            yield fields, int(count)


def main():
    root = sys.argv[1] if len(sys.argv) > 1 else "build/coverage"
    inputs = sorted(glob.glob(os.path.join(root, "test", "*", "coverage.dat")))

    # Named tests limit the merge to their own data
    if len(sys.argv) > 2:
        names = set(sys.argv[2:])
        inputs = [p for p in inputs if os.path.basename(os.path.dirname(p)) in names]
    if not inputs:
        print(f"FAIL coverage: no coverage data under {root}/test")
        return 1
    tests = [os.path.basename(os.path.dirname(p)) for p in inputs]
    failed = []
    for test in tests:
        result = os.path.join(root, "test", test, "result")
        if not os.path.exists(result) or not open(result).read().startswith("PASS"):
            failed.append(test)
    print(f"coverage: merging {len(inputs)} tests")

    # Merge every test's data with Verilator's tool, then annotate the sources
    merged = os.path.join(root, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
    print(f"coverage: merged data in {merged}")
    annotate = os.path.join(root, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, merged], check=True,
                   stdout=subprocess.DEVNULL)
    print(f"coverage: annotated sources in {annotate}")

    # Count each source point once, hit if any instance in any test hit it
    points = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    unmapped = set()
    return_arms = set()
    for fields, count in parse(merged):
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if kind in ("covergroup", "user"):
            # Covergroup bins are named by group, point and bin, cover properties by label
            name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
            bins[(path, fields.get("l", "0"), name)] += count
            continue
        if kind not in DESIGN_KINDS or any(fnmatch.fnmatch(path, p) for p, _ in EXCLUDED):
            continue
        unit = unit_of(path)
        if unit is None:
            unmapped.add(path)
            continue
        if return_arm(path, fields):
            return_arms.add((path, fields.get("l", "0")))
            continue

        # A line is a source line inside the statements of a line or branch point
        if kind in ("line", "branch"):
            for line in statement_lines(fields.get("S", "")):
                points[(unit, "line", path, line, "", "")] += count

        # Branches are Verilator's branch points and the line points of case items and if arms
        arm = fields.get("o", "")
        if kind == "line" and arm in ("case", "if", "elsif", "else"):
            kind = "branch"
        if kind != "line":
            key = (unit, kind, path, int(fields.get("l", "0")), fields.get("n", ""), arm)
            points[key] += count
    if unmapped:
        print("FAIL coverage: design files with no unit: " + " ".join(sorted(unmapped)))
        return 1

    print(f"coverage: {len(return_arms)} source points left out, each a {RETURN_ARM_REASON}")
    for path, line in sorted(return_arms):
        print(f"left out: {path}:{line}")

    # Tally per unit
    total = collections.defaultdict(int)
    hit = collections.defaultdict(int)
    missed = collections.defaultdict(list)
    for (unit, kind, path, line, column, what), count in points.items():
        total[(unit, kind)] += 1
        if count:
            hit[(unit, kind)] += 1
        elif kind != "toggle":
            missed[unit].append((path, line, kind, what))

    # Print the table and write each unit's uncovered points
    report_dir = os.path.join(root, "report")
    os.makedirs(report_dir, exist_ok=True)
    short = 0
    print(f"{'unit':58} {'lines':>16} {'branches':>16} {'toggles':>18}")
    for index, (unit, _) in enumerate(UNITS):
        cells = []
        for kind in DESIGN_KINDS:
            count, covered = total[(unit, kind)], hit[(unit, kind)]
            share = 100.0 * covered / count if count else 0.0
            cells.append(f"{covered}/{count} {share:5.1f}%" if count else "no data")
            if kind != "toggle" and (not count or share < 90.0):
                short += 1
        print(f"{unit:58} {cells[0]:>16} {cells[1]:>16} {cells[2]:>18}")
        with open(os.path.join(report_dir, f"unit{index + 1:02d}.txt"), "w") as out:
            out.write(f"{unit}\n")
            for path, first, last, kind, what in ranges(missed[unit]):
                span = f"{first}" if first == last else f"{first}-{last}"
                out.write(f"{path}:{span} {kind} {what}\n")

    # Name every cover bin and cover property never hit
    never = sorted(k for k, v in bins.items() if v == 0)
    with open(os.path.join(report_dir, "bins.txt"), "w") as out:
        for path, line, name in sorted(bins):
            out.write(f"{bins[(path, line, name)]:10d} {path}:{line} {name}\n")
    print(f"coverage: {len(bins) - len(never)} of {len(bins)} cover bins and properties hit")
    for path, line, name in never:
        print(f"never hit: {name} ({path}:{line})")
    print(f"coverage: uncovered points per unit in {report_dir}")
    for test in failed:
        print(f"coverage: {test} did not pass, its data is merged as run")

    if short or never:
        print(f"FAIL coverage: {short} line or branch figures below 90%, {len(never)} bins never hit")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
