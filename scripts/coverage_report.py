#!/usr/bin/env python3
# RTL coverage summary
import argparse
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
BRANCH_ARMS = {"if", "else", "elsif", "case"}


def read_points(path):
    points = []
    with open(path) as handle:
        for text in handle:
            match = POINT.match(text)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_lines(path):
    lines = defaultdict(dict)
    source = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = text[3:]
            elif text.startswith("DA:") and source:
                number, count = text[3:].split(",")[:2]
                lines[source][int(number)] = int(count)
    return lines


def read_exclusions(path):
    exclusions = []
    rules = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            rule = re.match(r"^rule:(\S+)\s+(.+)$", text)
            if rule:
                if rule.group(1) not in RULES:
                    sys.exit(f"FAIL coverage.exclusions: line {number} names an unknown rule")
                rules[rule.group(1)] = rule.group(2)
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(.+)$", text)
            if not match:
                sys.exit(f"FAIL coverage.exclusions: line {number} needs file:first[-last] and a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append((match.group(1), first, last, match.group(4)))
    return exclusions, rules


def property_lines(text):
    lines = set()
    arms = set()
    inside = False
    for number, line in enumerate(text, 1):
        if re.match(r"^\s*property\b", line):
            inside = True
        if inside:
            lines.add(number)
        if re.match(r"^\s*endproperty\b", line):
            inside = False
    return lines, arms


def function_return_lines(text):
    lines = set()
    arms = set()
    inside = False
    for number, line in enumerate(text, 1):
        if re.match(r"^\s*function\b", line):
            inside = True
        elif re.match(r"^\s*endfunction\b", line):
            inside = False
        elif inside and re.match(r"^\s*[^/]+:\s*return\b", line):
            lines.add(number)
            arms.add(number)
        elif inside and re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(.*\bbegin\s*$", line):
            indent = len(line) - len(line.lstrip())
            body = []
            for later, follow in enumerate(text[number:], number + 1):
                if re.match(r"^\s*end\b", follow) and len(follow) - len(follow.lstrip()) == indent:
                    break
                body.append((later, follow))
            if any(re.match(r"^\s*return\b", follow) for _, follow in body):
                lines.update(later for later, _ in body)
                arms.add(number)
    return lines, arms


RULES = {"properties": property_lines, "function-returns": function_return_lines}


def rule_exclusions(rules, sources):
    exclusions = []
    arm_exclusions = []
    for source in sorted(sources):
        with open(source) as handle:
            text = handle.read().splitlines()
        for name, reason in rules.items():
            lines, arms = RULES[name](text)
            exclusions.extend((source, line, line, reason) for line in sorted(lines))
            arm_exclusions.extend((source, line, line, reason) for line in sorted(arms))
    return exclusions, arm_exclusions


def excluded(exclusions, source, line):
    return any(source == path and first <= line <= last for path, first, last, _ in exclusions)


def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) > 2 else "top"


def point_lines(point):
    spans = point.get("S")
    if not spans:
        return [int(point["l"])]
    result = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        result.extend(range(int(first), int(last or first) + 1))
    return result


def known_issues(path):
    with open(path) as handle:
        return set(re.findall(r"^\s*\* - ``([^`]+)``\s*$", handle.read(), re.MULTILINE))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in groups)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-issues", required=True)
    parser.add_argument("--probe", required=True)
    parser.add_argument("--probe-source", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    exclusions, rules = read_exclusions(args.exclude)
    rtl = lambda source: source.startswith("rtl/")
    line_records = read_lines(args.info)
    # Keep the return rule only while the probe still shows the fault
    if "function-returns" in rules:
        with open(args.probe_source) as handle:
            _, probe_arms = function_return_lines(handle.read().splitlines())
        probe_counts = [point["count"] for point in read_points(args.probe)
                        if int(point["l"]) in probe_arms and point.get("o") in ("if", "case")]
        if not probe_counts:
            print("FAIL coverage.probe: the return probe left no points")
            return 1
        if any(probe_counts):
            print("coverage: the return probe counts its returning arms, so function-returns is not applied")
            del rules["function-returns"]
        else:
            print(f"coverage: the return probe shows {len(probe_counts)} returning arms at zero, "
                  "so function-returns is applied")
    rule_lines, rule_arms = rule_exclusions(rules, [source for source in line_records if rtl(source)])
    line_exclusions = exclusions + rule_lines
    arm_exclusions = exclusions + rule_arms

    # Count lines from the lcov records
    line_hit = defaultdict(int)
    line_total = defaultdict(int)
    missed_lines = defaultdict(list)
    excluded_lines = 0
    excluded_line_hits = 0
    for source, counts in line_records.items():
        if not rtl(source):
            continue
        for line, count in counts.items():
            if excluded(line_exclusions, source, line):
                excluded_lines += 1
                excluded_line_hits += 1 if count else 0
                continue
            line_total[source] += 1
            if count:
                line_hit[source] += 1
            else:
                missed_lines[source].append(line)

    # Count branch arms once per source location over every instance
    arm_counts = defaultdict(int)
    user_points = []
    group_points = []
    for point in read_points(args.data):
        if point.get("page", "").startswith("v_user"):
            user_points.append(point)
        elif point.get("page", "").startswith("v_covergroup"):
            group_points.append(point)
        elif point.get("o") in BRANCH_ARMS:
            arm_counts[(point.get("f", ""), int(point["l"]), point["o"])] += point["count"]
    arm_hit = defaultdict(int)
    arm_total = defaultdict(int)
    missed_arms = defaultdict(list)
    excluded_arms = 0
    excluded_arm_hits = 0
    for (source, line, kind), count in arm_counts.items():
        if not rtl(source):
            continue
        if excluded(arm_exclusions, source, line) and (kind in ("if", "elsif", "case") or
                                                        excluded(exclusions, source, line)):
            excluded_arms += 1
            excluded_arm_hits += 1 if count else 0
            continue
        arm_total[source] += 1
        if count:
            arm_hit[source] += 1
        else:
            missed_arms[source].append((line, kind))

    # Print the per-file and per-unit tables
    report = []
    report.append(f"{'File':44} {'Lines':>15} {'Line %':>7} {'Branches':>15} {'Branch %':>8}")
    units = defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(set(line_total) | set(arm_total)):
        lh, lt, bh, bt = line_hit[source], line_total[source], arm_hit[source], arm_total[source]
        report.append(f"{source:44} {lh:>7}/{lt:<7} {percent(lh, lt):7.2f} {bh:>7}/{bt:<7} {percent(bh, bt):8.2f}")
        unit = units[unit_of(source)]
        for index, value in enumerate((lh, lt, bh, bt)):
            unit[index] += value
    report.append("")
    report.append(f"{'Unit':12} {'Lines':>15} {'Line %':>7} {'Branches':>15} {'Branch %':>8}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        lh, lt, bh, bt = units[name]
        report.append(f"{name:12} {lh:>7}/{lt:<7} {percent(lh, lt):7.2f} {bh:>7}/{bt:<7} {percent(bh, bt):8.2f}")
        total = [a + b for a, b in zip(total, units[name])]
    lh, lt, bh, bt = total
    report.append(f"{'total':12} {lh:>7}/{lt:<7} {percent(lh, lt):7.2f} {bh:>7}/{bt:<7} {percent(bh, bt):8.2f}")
    raw = (lh + excluded_line_hits, lt + excluded_lines, bh + excluded_arm_hits, bt + excluded_arms)
    report.append(f"{'no exclusion':12} {raw[0]:>7}/{raw[1]:<7} {percent(raw[0], raw[1]):7.2f} "
                  f"{raw[2]:>7}/{raw[3]:<7} {percent(raw[2], raw[3]):8.2f}")
    report.append(f"excluded: {excluded_lines} lines and {excluded_arms} branch arms "
                  f"by {len(exclusions)} ranges and {len(rules)} rules")
    report.append(f"user cover points: {len(user_points)}, "
                  f"hit {sum(1 for point in user_points if point['count'])}")
    report.append(f"covergroup bins: {len(group_points)}, "
                  f"hit {sum(1 for point in group_points if point['count'])}")
    failures = []

    # Count each test plan cover point from its covergroup bin
    bin_counts = defaultdict(int)
    for point in group_points:
        bin_counts[point.get("h", "").rsplit(".", 1)[-1]] += point["count"]
    known = known_issues(args.known_issues)
    unlisted = []
    report.append("")
    report.append(f"{'Cover point':34} {'Bin':30} {'Count':>8}  Result")
    with open(args.cover_points) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            name, bin_name = [field.strip() for field in text.split("|")[:2]]
            if bin_name not in bin_counts:
                count, result = "-", "missing"
            else:
                count = bin_counts[bin_name]
                result = "hit" if count else "missed"
            if result != "hit" and f"cover.{bin_name}" in known:
                result += ", known issue"
            elif result != "hit":
                unlisted.append(bin_name)
            report.append(f"{name:34} {bin_name:30} {count:>8}  {result}")
            if result != "hit":
                failures.append(f"FAIL cover.{bin_name}: {name} {result.split(',')[0]}")

    # List what was never reached
    detail = []
    for source in sorted(set(missed_lines) | set(missed_arms)):
        detail.append(f"{source}")
        if missed_lines[source]:
            detail.append(f"  lines never run: {ranges(missed_lines[source])}")
        if missed_arms[source]:
            arms = " ".join(f"{line}:{kind}" for line, kind in sorted(missed_arms[source]))
            detail.append(f"  branch arms never taken: {arms}")

    print("\n".join(report))
    with open(f"{args.out}/summary.txt", "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(f"{args.out}/uncovered.txt", "w") as handle:
        handle.write("\n".join(detail) + "\n")
    print(f"coverage: uncovered lines and arms listed in {args.out}/uncovered.txt")

    # Fail below the target
    line_percent = percent(lh, lt)
    branch_percent = percent(bh, bt)
    status = 0
    for line in failures:
        print(line)
    if unlisted:
        print(f"coverage: {len(unlisted)} cover points missed and not in the known issues")
        status = 1
    if lt == 0:
        print("FAIL coverage.total: no RTL line points found")
        return 1
    if line_percent < args.target or branch_percent < args.target:
        print(f"FAIL coverage.total: lines {line_percent:.2f} %, branches {branch_percent:.2f} %, "
              f"target {args.target:.0f} %")
        return 1
    print(f"PASS coverage.total: lines {line_percent:.2f} %, branches {branch_percent:.2f} %")
    return status


if __name__ == "__main__":
    sys.exit(main())
