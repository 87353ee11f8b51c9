#!/usr/bin/env python3
import argparse
import fnmatch
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TARGET = 90.0


def read_rows(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                rows.append((number, text.split(None, 1)))
    return rows


def read_points(path):
    """Return (fields, count) of every point of a coverage data file."""
    points = []
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError("%s is not a coverage data file" % path)
    for number, line in enumerate(lines[1:], 2):
        if not line.startswith("C '") or "' " not in line:
            raise ValueError("%s:%d: unparsed line" % (path, number))
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        points.append((fields, int(count)))
    return points


def merge(files, output):
    """Merge with verilator_coverage, failing on an empty or missing result."""
    result = subprocess.run(["verilator_coverage", "--write", output] + files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(output):
        raise RuntimeError("merge into %s failed: %s" % (output, result.stderr.strip()))
    points = read_points(output)
    if not points:
        raise RuntimeError("merge into %s is empty" % output)
    return points


def code_points(points, exclusions):
    """Line and branch points of the RTL, instances folded onto their source line."""
    folded = {}
    for fields, count in points:
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        line = int(fields["l"])
        rule = next((rule for rule in exclusions if rule[0] == path and rule[1] <= line <= rule[2]),
                    None)
        if rule is not None:
            rule[3] += 1
            continue
        key = (kind, path, line, fields.get("n"), fields.get("o"))
        folded[key] = folded.get(key, 0) + count
    return folded


def figure(folded, kind):
    counts = [count for key, count in folded.items() if key[0] == kind]
    if not counts:
        return 0, 0, 0.0
    hit = sum(count > 0 for count in counts)
    return hit, len(counts), 100.0 * hit / len(counts)


def holes(folded, limit):
    """Largest groups of missed points per file, as line ranges."""
    missed = {}
    for (kind, path, line, _, _), count in folded.items():
        if count == 0:
            missed.setdefault(path, set()).add(line)
    report = []
    for path, lines in sorted(missed.items(), key=lambda item: -len(item[1]))[:limit]:
        ranges = []
        for line in sorted(lines):
            if ranges and line - ranges[-1][1] <= 3:
                ranges[-1][1] = line
            else:
                ranges.append([line, line])
        text = ", ".join("%d" % a if a == b else "%d-%d" % (a, b) for a, b in ranges)
        report.append("  %-28s %4d lines with missed points: %s" % (path, len(lines), text))
    return report


def main():
    parser = argparse.ArgumentParser(
        description="Merge the coverage data of make test and check it against the targets.")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions"))
    parser.add_argument("--unhit", default=os.path.join(ROOT, "dv", "coverage", "unhit_bins"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.list"))
    parser.add_argument("--holes", type=int, default=12, help="files listed with missed lines")
    args = parser.parse_args()
    data_dir = os.path.join(os.path.abspath(args.build_dir), "coverage")
    problems = []
    for path in (args.list, args.exclusions, args.unhit):
        if not os.path.isfile(path):
            sys.exit("FAIL: %s is missing" % path)

    # TESTS AND THEIR DATA
    # Data written before the last change to the RTL no longer describes it.
    rtl_dir = os.path.join(ROOT, "rtl")
    rtl_time = max(os.path.getmtime(os.path.join(rtl_dir, name)) for name in os.listdir(rtl_dir)
                   if name.endswith((".sv", ".f")))
    groups = {"default": [], "minimal": []}
    unit_files = []
    missing = []
    stale = []
    for _, words in read_rows(args.list):
        name, rest = words[0], words[1].split()
        path = os.path.join(data_dir, name + ".dat")
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            missing.append(name)
            continue
        if os.path.getmtime(path) < rtl_time:
            stale.append(name)
        minimal = any("min" in word or "lane" in word for word in rest[:2])
        groups["minimal" if minimal else "default"].append(path)
        if not name.startswith("top_"):
            unit_files.append(path)
    # A listed test that an assertion stopped writes no data. It is named
    # here and left out of the merge, and any other missing data fails.
    known = {words[0] for _, words in read_rows(args.known)}
    stopped = [name for name in missing if name in known]
    missing = [name for name in missing if name not in known]
    if stopped:
        print("no coverage data of %d test(s) on the known-issues list, left out: %s"
              % (len(stopped), ", ".join(stopped)))
    if missing:
        problems.append("no coverage data of %d test(s): %s" % (len(missing), ", ".join(missing)))
    if stale:
        problems.append("coverage data older than the RTL of %d test(s): %s"
                        % (len(stale), ", ".join(stale)))

    # EXCLUSIONS
    exclusions = []
    for number, words in read_rows(args.exclusions):
        where = words[0].split(":")
        if len(words) < 2 or len(where) > 2:
            problems.append("%s:%d: expected <file>[:<first>[-<last>]] <reason>"
                            % (args.exclusions, number))
            continue
        first, last = 1, 10**9
        if len(where) == 2:
            bounds = where[1].split("-")
            first, last = int(bounds[0]), int(bounds[-1])
        exclusions.append([where[0], first, last, 0, number])

    # LINE AND BRANCH
    for name in os.listdir(data_dir) if os.path.isdir(data_dir) else []:
        if name.startswith("merged_"):
            os.remove(os.path.join(data_dir, name))
    merged_points = []
    print("%-22s %8s %18s %18s" % ("data", "tests", "line", "branch"))
    for label, files in [("default build", groups["default"]), ("minimal build", groups["minimal"]),
                         ("unit tests", unit_files),
                         ("merged", groups["default"] + groups["minimal"])]:
        if not files:
            problems.append("no coverage data for " + label)
            continue
        output = os.path.join(data_dir, "merged_%s.dat" % label.split()[0].replace("merged", "all"))
        try:
            points = merge(files, output)
        except (RuntimeError, ValueError) as error:
            problems.append(str(error))
            continue
        for rule in exclusions:
            rule[3] = 0
        folded = code_points(points, exclusions)
        line = figure(folded, "line")
        branch = figure(folded, "branch")
        print("%-22s %8d %7d/%-6d%5.1f%% %7d/%-6d%5.1f%%"
              % ((label, len(files)) + line + branch))
        if label == "merged":
            merged_points = points
            for kind, (hit, total, percent) in (("line", line), ("branch", branch)):
                if total == 0:
                    problems.append("no %s points in the merged data" % kind)
                elif percent < TARGET:
                    problems.append("merged %s coverage %.1f%% is below %.0f%%"
                                    % (kind, percent, TARGET))
            for path, first, last, used, number in exclusions:
                if not used:
                    problems.append("%s:%d: exclusion %s matches no point"
                                    % (args.exclusions, number, path))
            print("\nFiles with the most missed line and branch points (merged):")
            print("\n".join(holes(folded, args.holes)))

    # COVERGROUPS
    reasons = [(words[0], words[1] if len(words) > 1 else "") for _, words in read_rows(args.unhit)]
    bins = {}
    for fields, count in merged_points:
        if fields.get("t") == "covergroup":
            name = fields.get("h", "").replace("__vlAnonCG_", "")
            bins[name] = bins.get(name, 0) + count
    if merged_points and not bins:
        problems.append("no covergroup bins in the merged data")
    unhit = sorted(name for name, count in bins.items() if count == 0)
    print("\nCovergroup bins: %d of %d hit" % (len(bins) - len(unhit), len(bins)))
    used = set()
    for name in unhit:
        reason = next((text for pattern, text in reasons if fnmatch.fnmatchcase(name, pattern)), "")
        used.update(pattern for pattern, _ in reasons if fnmatch.fnmatchcase(name, pattern))
        print("  unhit %-48s %s" % (name, reason or "NO REASON GIVEN"))
        if not reason:
            problems.append("unhit bin %s has no reason in %s" % (name, args.unhit))
    for pattern, text in reasons:
        if not text:
            problems.append("%s: %s has no reason" % (args.unhit, pattern))
        elif bins and pattern not in used:
            problems.append("%s: %s matches no unhit bin" % (args.unhit, pattern))

    if problems:
        print("\nFAIL")
        for problem in problems:
            print("  " + problem)
        sys.exit(1)
    print("\nPASS")


if __name__ == "__main__":
    main()
