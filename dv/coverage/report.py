import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict


def rtl_path(path):
    index = path.rfind("rtl/")
    return path[index:] if index >= 0 else None


def read_points(name):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(name, errors="replace") as data:
        for text in data:
            match = pattern.match(text.strip())
            if match:
                fields = dict(
                    item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item
                )
                yield fields, int(match.group(2))


def span_lines(span):
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first:
            yield from range(int(first), int(last or first) + 1)


def read_code(name):
    # A line counts as hit when any block or branch body containing it ran,
    # in any instance of either build. A branch is one direction of one if,
    # case item or conditional, merged the same way.
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for fields, count in read_points(name):
        source = rtl_path(fields.get("f", ""))
        page = fields.get("page", "")
        if source is None:
            continue
        if not (page.startswith("v_line") or page.startswith("v_branch")):
            continue
        # The lines of a branch body are listed with the branch only
        for line in span_lines(fields.get("S", "")):
            lines[source][line] = lines[source].get(line, 0) + count
        if page.startswith("v_branch"):
            key = (int(fields["l"]), fields.get("o", ""), fields.get("S", ""))
            branches[source][key] = branches[source].get(key, 0) + count
    return lines, branches


def block_lines(body, first):
    # From an `ifdef or `ifndef line to its `else or `endif
    found = {first}
    depth = 0
    for number in range(first + 1, len(body) + 1):
        found.add(number)
        word = body[number - 1]
        if word.startswith("`ifdef") or word.startswith("`ifndef"):
            depth += 1
        elif word.startswith("`endif") or (word.startswith("`else") and depth == 0):
            if depth == 0:
                break
            depth -= 1
    return found


def read_exclusions(name, files):
    # One entry a line, tab separated: file pattern, the exact text of the
    # first excluded line, how many lines from it, and the reason. The text
    # anchors the entry, so an entry whose line changed fails, and so does an
    # entry that no longer covers any measured line.
    excluded = defaultdict(dict)
    entries = []
    problems = []
    with open(name) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            where = f"{name}:{number}"
            fields = text.split("\t")
            if len(fields) != 4 or not fields[3].strip():
                problems.append(f"{where}: needs file, line text, count and reason")
                continue
            pattern, anchor, count, reason = fields
            matched = [f for f in files if fnmatch.fnmatch(f, pattern)]
            if not matched:
                problems.append(f"{where}: {pattern} matches no measured file")
            chosen = defaultdict(set)
            reported = len(problems)
            for path in matched:
                with open(path) as source:
                    body = [line.strip() for line in source]
                starts = [k + 1 for k, line in enumerate(body) if line == anchor.strip()]
                if count == "block":
                    for first in starts:
                        chosen[path] |= block_lines(body, first)
                elif len(starts) == 1:
                    chosen[path] = set(range(starts[0], starts[0] + int(count)))
                elif starts or "*" not in pattern:
                    problems.append(f"{where}: {len(starts)} lines of {path} read '{anchor}'")
            if matched and not chosen and len(problems) == reported:
                problems.append(f"{where}: no line of {pattern} reads '{anchor}'")
            for path, lines in chosen.items():
                for line in lines:
                    excluded[path][line] = reason
            entries.append((where, chosen))
    return excluded, entries, problems


def read_user_points(name):
    # Cover properties by label, summed over instances, generate scopes and builds
    points = defaultdict(int)
    for fields, count in read_points(name):
        if fields.get("page", "").startswith("v_user") and "dv/coverage/" in fields.get("f", ""):
            points[fields.get("o", "")] += count
    return points


def plan_points(name):
    with open(name) as plan:
        return sorted(set(re.findall(r"``(c_\w+)``", plan.read())))


def check_runs(folder):
    # Every test that passed must have left its data. A failed test is not
    # counted, and make test reports it.
    problems = []
    summary = os.path.join(folder, "complete")
    if not os.path.exists(summary):
        return [f"{folder} holds no finished test run"]
    with open(summary) as results:
        for text in results:
            verdict, _, rest = text.partition(" ")
            test = rest.strip().split(":")[0]
            if verdict == "PASS" and not os.path.exists(os.path.join(folder, test + ".dat")):
                problems.append(f"{test} passed but left no coverage data")
            elif verdict != "PASS":
                print(f"NOTE  {test} failed and is not counted")
    return problems


def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--gaps")
    parser.add_argument("--since")
    parser.add_argument("--runs")
    args = parser.parse_args()

    lines, branches = read_code(args.data)
    files = sorted(set(lines) | set(branches))
    excluded, entries, problems = read_exclusions(args.exclude, files)
    for where, chosen in entries:
        if chosen and not any(line in lines[path] for path in chosen for line in chosen[path]):
            problems.append(f"{where}: excludes no measured line")
    status = 0
    if args.since and os.path.exists(args.since):
        start = os.path.getmtime(args.since)
        for path in files:
            if os.path.getmtime(path) > start:
                problems.append(f"{path} changed after the measurement started")
    if args.runs:
        problems += check_runs(args.runs)
    for problem in problems:
        print("ERROR", problem)
        status = 1

    # LINES AND BRANCHES
    totals = [0, 0, 0, 0, 0]
    gaps = []
    print(f"{'file':32} {'lines':>15} {'branches':>15} {'excluded':>8}")
    for path in files:
        skip = excluded.get(path, {})
        line_points = {k: v for k, v in lines[path].items() if k not in skip}
        branch_points = {k: v for k, v in branches[path].items() if k[0] not in skip}
        dropped = len(lines[path]) - len(line_points) + len(branches[path]) - len(branch_points)
        line_hit = sum(1 for v in line_points.values() if v > 0)
        branch_hit = sum(1 for v in branch_points.values() if v > 0)
        totals[0] += line_hit
        totals[1] += len(line_points)
        totals[2] += branch_hit
        totals[3] += len(branch_points)
        totals[4] += dropped
        print(
            f"{path:32} {line_hit:5}/{len(line_points):5} {percent(line_hit, len(line_points)):5.1f}%"
            f" {branch_hit:5}/{len(branch_points):5} {percent(branch_hit, len(branch_points)):5.1f}%"
            f" {dropped:8}"
        )
        missed_lines = [k for k, v in line_points.items() if v == 0]
        missed_branches = sorted({k[0] for k, v in branch_points.items() if v == 0})
        if missed_lines or missed_branches:
            gaps.append(f"{path} lines {ranges(missed_lines)} branches {ranges(missed_branches)}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(
        f"{'total':32} {totals[0]:5}/{totals[1]:5} {line_total:5.1f}%"
        f" {totals[2]:5}/{totals[3]:5} {branch_total:5.1f}% {totals[4]:8}"
    )
    if args.gaps:
        with open(args.gaps, "w") as out:
            out.write("\n".join(gaps) + "\n")
    if line_total < args.min or branch_total < args.min:
        print(f"FAIL  line or branch coverage below {args.min:.0f}%")
        status = 1

    # COVER POINTS OF THE PLAN
    points = read_user_points(args.data)
    wanted = plan_points(args.plan)
    if not wanted:
        print("FAIL  no cover points found in the test plan")
        status = 1
    hit = 0
    for name in wanted:
        count = points.get(name)
        if count is None:
            print(f"MISS  {name} (not in the data)")
            status = 1
        elif count == 0:
            print(f"MISS  {name}")
            status = 1
        else:
            print(f"HIT   {name} {count}")
            hit += 1
    for name in sorted(set(points) - set(wanted)):
        print(f"NOTE  {name} is measured but not in the plan")
    print(f"{hit} of {len(wanted)} cover points hit")
    return status


if __name__ == "__main__":
    sys.exit(main())
