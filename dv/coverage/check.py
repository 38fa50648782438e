#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

BRANCH_KINDS = {"if", "else", "elsif", "case"}


def read_points(path):
    """Return the points of a verilator_coverage data file as (fields, count)."""
    points = []
    for number, line in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            if line.startswith("#") or not line.strip():
                continue
            raise SystemExit(f"{path}:{number}: line not understood: {line[:80]}")
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"{path}:{number}: point not understood: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Rows of 'file  /regex/  reason' or 'file  assertions  reason'.

    A regex takes the points on the lines of file whose source matches it. The word assertions
    takes the points between `ifndef SYNTHESIS and its `endif. A file of * means every file.
    """
    rows = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+)\s+(/(?:[^/\\]|\\.)+/|assertions)\s+(\S.*)", text)
        if not match:
            raise SystemExit(f"{path}:{number}: expected 'file  /regex/|assertions  reason', found '{text}'")
        fields = match.groups()
        regex = fields[1] != "assertions"
        rows.append({"file": fields[0], "pattern": fields[1],
                     "regex": re.compile(fields[1][1:-1]) if regex else None,
                     "reason": fields[2], "where": f"{path}:{number}", "points": 0})
    return rows


def assertion_lines(lines):
    """Line numbers between `ifndef SYNTHESIS and its `endif."""
    inside = set()
    depth = 0
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if depth == 0 and re.match(r"`ifndef\s+SYNTHESIS\b", text):
            depth = 1
        elif depth and re.match(r"`if(n?def)?\b", text):
            depth += 1
        elif depth and text.startswith("`endif"):
            depth -= 1
        if depth:
            inside.add(number)
    return inside


def excluded_by(row, path, line, sources, assertions):
    if row["file"] not in ("*", path):
        return False
    if row["regex"] is None:
        return line in assertions[path]
    text = sources[path][line - 1] if line <= len(sources[path]) else ""
    return bool(row["regex"].search(text))


def read_plan(path):
    """Rows of 'name  cover label...' or 'name  test module.test'."""
    rows = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split()
        if len(fields) < 3 or fields[1] not in ("cover", "test"):
            raise SystemExit(f"{path}:{number}: expected 'name cover|test item...', found '{text}'")
        rows.append((fields[0], fields[1], fields[2:]))
    return rows


def test_outcome(results, name):
    module, _, test = name.partition(".")
    try:
        root = ElementTree.parse(pathlib.Path(results) / f"{module}.xml").getroot()
    except (OSError, ElementTree.ParseError):
        return "no results file"
    for case in root.iter("testcase"):
        if case.get("name") == test:
            if case.find("failure") is not None or case.find("error") is not None:
                return "failed"
            if case.find("skipped") is not None:
                return "skipped"
            return "passed"
    return "not recorded"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    text = f"{percent(hit, total):6.1f} %" if total else "     - "
    return f"{text} {hit:4}/{total:<4}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--modules", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--status", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--source", default="rtl/")
    parser.add_argument("--threshold", type=float, required=True)
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    # DATA FILES
    files = []
    for module in args.modules.split():
        data = pathlib.Path(args.results) / module / "coverage.dat"
        if data.exists():
            files.append(str(data))
        elif (pathlib.Path(args.results) / f"{module}.log").exists():
            problems.append(f"{module} ran and wrote no {data}")
        else:
            problems.append(f"{module} has not run, so {data} is missing")
    if not files:
        problems.append("no coverage data")
        return finish(args, out, [], problems)

    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + files
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0 or not merged.exists():
        problems.append(f"verilator_coverage --write failed: {run.stderr.strip()[:400]}")
        return finish(args, out, [], problems)
    report = subprocess.run(["verilator_coverage", "--report", "summary", str(merged)],
                            capture_output=True, text=True)
    (out / "verilator_summary.txt").write_text(report.stdout + report.stderr)

    # POINTS
    # Entries that differ only in their hierarchy (the unit testbench and the top) are one point
    code = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind == "user":
            user[fields.get("o", "")] += count
        elif kind in ("line", "branch") and fields.get("f", "").startswith(args.source):
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
                   fields.get("S", fields["l"]))
            code[key] += count

    # EXCLUSIONS
    exclusions = read_exclusions(args.exclusions)
    sources = {}
    kept = {}
    excluded = []
    assertions = {}
    for key, count in code.items():
        path, line = key[0], key[1]
        if path not in sources:
            sources[path] = pathlib.Path(path).read_text(errors="replace").splitlines()
            assertions[path] = assertion_lines(sources[path])
        rule = next((row for row in exclusions if excluded_by(row, path, line, sources, assertions)), None)
        if rule:
            rule["points"] += 1
            excluded.append((key, count, rule))
        else:
            kept[key] = count
    for row in exclusions:
        if row["points"] == 0:
            problems.append(f"exclusion {row['where']} matches no point ({row['file']} {row['pattern']})")

    # FIGURES
    # A branch point is an arm of an if or case, or a branch of an expression. A line counts once
    # for every point whose span holds it, and it is covered when all of them were hit.
    per_file = collections.defaultdict(lambda: {"branch": [0, 0], "lines": {}})
    for (path, line, _, kind, comment, span), count in kept.items():
        entry = per_file[path]
        if kind == "branch" or comment in BRANCH_KINDS:
            entry["branch"][0] += count > 0
            entry["branch"][1] += 1
        for number in span_lines(span):
            entry["lines"][number] = entry["lines"].get(number, True) and count > 0

    rows = []
    total = {"lines": [0, 0], "branch": [0, 0]}
    for path in sorted(per_file):
        entry = per_file[path]
        lines_hit = sum(entry["lines"].values())
        lines_total = len(entry["lines"])
        rows.append((path, lines_hit, lines_total, entry["branch"][0], entry["branch"][1]))
        total["lines"][0] += lines_hit
        total["lines"][1] += lines_total
        total["branch"][0] += entry["branch"][0]
        total["branch"][1] += entry["branch"][1]

    lines_figure = percent(*total["lines"])
    branch_figure = percent(*total["branch"])
    if lines_figure < args.threshold:
        problems.append(f"line coverage {lines_figure:.1f} % is below {args.threshold:g} %")
    if branch_figure < args.threshold:
        problems.append(f"branch coverage {branch_figure:.1f} % is below {args.threshold:g} %")

    # COVER POINTS OF THE TEST PLAN
    plan_rows = []
    for name, kind, items in read_plan(args.plan):
        if kind == "cover":
            for label in items:
                if label not in user:
                    plan_rows.append((name, label, "missing from the data"))
                    problems.append(f"cover point {name}: {label} is not in the coverage data")
                else:
                    plan_rows.append((name, label, f"{user[label]} hits"))
                    if user[label] == 0:
                        problems.append(f"cover point {name}: {label} was not hit")
        else:
            for test in items:
                outcome = test_outcome(args.results, test)
                plan_rows.append((name, test, f"asserted in the test, {outcome}"))
                if outcome != "passed":
                    problems.append(f"cover point {name}: test {test} {outcome}")

    # UNCOVERED POINTS
    with open(out / "uncovered.txt", "w") as listing:
        for (path, line, column, kind, comment, span), count in sorted(kept.items()):
            if count == 0:
                text = sources[path][line - 1].strip() if line <= len(sources[path]) else ""
                listing.write(f"{path}:{line}:{column} {comment} lines {span}: {text}\n")
    with open(out / "excluded.txt", "w") as listing:
        for (path, line, column, kind, comment, span), count, rule in sorted(excluded, key=lambda x: x[0]):
            listing.write(f"{path}:{line}:{column} {comment} hits {count} ({rule['where']})\n")

    text = [f"coverage of {args.source} from {len(files)} data files, threshold {args.threshold:g} %",
            "",
            f"{'file':32} {'lines':>18} {'branches':>18}"]
    for path, lines_hit, lines_total, branch_hit, branch_total in rows:
        text.append(f"{path:32} {figure(lines_hit, lines_total)} {figure(branch_hit, branch_total)}")
    text.append(f"{'whole design':32} {figure(*total['lines'])} {figure(*total['branch'])}")
    text.append("")
    text.append(f"excluded points: {len(excluded)}, by {args.exclusions}")
    for row in exclusions:
        text.append(f"  {row['points']:4}  {row['file']} {row['pattern']}: {row['reason']}")
    text.append("")
    text.append("test plan cover points:")
    for name, item, outcome in plan_rows:
        text.append(f"  {name:28} {item:36} {outcome}")
    return finish(args, out, text, problems)


def finish(args, out, text, problems):
    text = list(text)
    text.append("")
    for problem in problems:
        text.append(f"FAILED {problem}")
    status = "failed" if problems else "passed"
    text.append(f"coverage: {status}")
    (out / "summary.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    status_path = pathlib.Path(args.status)
    status_path.parent.mkdir(parents=True, exist_ok=True)
    status_path.write_text(status + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
