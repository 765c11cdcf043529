#!/usr/bin/env python3
"""Sums verilator_coverage output for rtl/ and lists the cover points.

Usage: report.py MERGED.info MERGED.dat EXCLUSIONS LIMIT_PERCENT [SOURCES.f]
"""
import collections
import fnmatch
import re
import sys


def read_exclusions(path):
    rules = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith('#'):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            sys.exit(f'{path}:{number}: exclusion without a reason')
        target = fields[0]
        first, last = 0, 1 << 30
        if ':' in target:
            target, span = target.split(':')
            first, _, last = span.partition('-')
            first = int(first)
            last = int(last or first)
        rules.append((target, first, last))
    return rules


def excluded(rules, path, line):
    return any(fnmatch.fnmatch(path, target) and first <= line <= last
               for target, first, last in rules)


def read_info(path, rules):
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    source = None
    for text in open(path):
        text = text.strip()
        if text.startswith('SF:'):
            source = text[3:]
        elif not source or not source.startswith('rtl/'):
            continue
        elif text.startswith('DA:'):
            line, count = text[3:].split(',')[:2]
            if not excluded(rules, source, int(line)):
                lines[(source, int(line))] += int(count)
        elif text.startswith('BRDA:'):
            line, block, branch, count = text[5:].split(',')
            if not excluded(rules, source, int(line)):
                branches[(source, int(line), block, branch)] += 0 if count == '-' else int(count)
    return lines, branches


def read_cover_points(path):
    points = collections.defaultdict(int)
    for text in open(path, encoding='latin-1'):
        match = re.match(r"C '(.*)' (\d+)", text)
        if not match:
            continue
        fields = dict(item.split('\x02', 1) for item in match.group(1).split('\x01') if '\x02' in item)
        if not fields.get('page', '').startswith('v_user'):
            continue
        hierarchy = fields.get('h', '')
        name = fields.get('o', '') or hierarchy.split('.')[-1]
        name = name.split('.')[-1]
        if name.startswith('c_'):
            points[name] += int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    info, dat, exclusion_path, limit = sys.argv[1:5]
    sources = sys.argv[5] if len(sys.argv) > 5 else None
    limit = float(limit)
    rules = read_exclusions(exclusion_path)
    lines, branches = read_info(info, rules)

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        per_file[source][0] += 1
        per_file[source][1] += count > 0
    for (source, *_), count in branches.items():
        per_file[source][2] += 1
        per_file[source][3] += count > 0

    print(f'{"file":40} {"lines":>14} {"branches":>14}')
    for source in sorted(per_file):
        total, hit, branch_total, branch_hit = per_file[source]
        print(f'{source:40} {hit:6}/{total:<6} {branch_hit:6}/{branch_total:<6}'
              f' {percent(hit, total):5.1f}% {percent(branch_hit, branch_total):5.1f}%')

    # RTL files that no coverage test instantiates have no data at all
    unmeasured = []
    if sources:
        for text in open(sources):
            text = text.strip()
            if text.startswith('rtl/') and text.endswith('.v') and text not in per_file and \
                    not excluded(rules, text, 0):
                unmeasured.append(text)
    for source in unmeasured:
        print(f'{source:40} not measured, no coverage test instantiates it')

    line_total = len(lines)
    line_hit = sum(1 for count in lines.values() if count)
    branch_total = len(branches)
    branch_hit = sum(1 for count in branches.values() if count)

    points = read_cover_points(dat)
    expected = re.findall(r'^\s*(c_\w+)\s*:', open('dv/coverage/lpps_cover_points.sv').read(), re.M)
    for name in expected:
        points.setdefault(name, 0)
    print()
    for name in sorted(points):
        print(f'{"HIT   " if points[name] else "MISSED"} {name} ({points[name]})')
    missed = sum(1 for count in points.values() if not count)
    print(f'cover points: {len(points) - missed} hit, {missed} missed')

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f'coverage: lines {line_hit}/{line_total} {line_percent:.1f}%, '
          f'branches {branch_hit}/{branch_total} {branch_percent:.1f}%, limit {limit:.0f}%')
    if unmeasured:
        print(f'coverage: {len(unmeasured)} RTL files not measured')
        return 1
    if line_total == 0 or line_percent < limit or branch_percent < limit:
        print('coverage: below the limit')
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())
