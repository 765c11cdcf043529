#!/usr/bin/env python3
"""Sums verilator_coverage output for rtl/ and lists the cover points.

Usage: report.py MERGED.info DATA_DIR EXCLUSIONS LIMIT_PERCENT SOURCES.f KNOWN.list
                 [FAMILY_32.info [OTHERS.info]]
"""
import collections
import fnmatch
import glob
import os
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
        page = fields.get('page', '')
        hierarchy = fields.get('h', '').split('.')
        if page.startswith('v_covergroup') and len(hierarchy) >= 2:
            name = hierarchy[-2]
        elif page.startswith('v_user'):
            name = (fields.get('o', '') or hierarchy[-1]).split('.')[-1]
        else:
            continue
        if name.startswith('c_'):
            points[name] += int(match.group(2))
    return points


def read_known(path):
    known = set()
    for text in open(path):
        fields = text.split()
        if fields and fields[0].startswith('c_'):
            known.add(fields[0])
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Files are grouped by unit: lpps_ibuf_voq.v counts with lpps_ibuf, and the
# plane's crosspoint and output scheduler with the plane
def unit_of(source):
    name = os.path.basename(source)
    if source.startswith('rtl/lib/'):
        return 'lib'
    unit = name[len('lpps_'):].split('.')[0].split('_')[0]
    return {'xpoint': 'plane', 'osch': 'plane'}.get(unit, unit)


def figure(lines, branches):
    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    return line_hit, len(lines), branch_hit, len(branches)


# The 32-port family: every point of its builds, and the points that no other
# build of the run has, which are the generate branches that only eight planes
# or eight beats elaborate
def family_report(family_path, others_path, rules, limit):
    lines, branches = read_info(family_path, rules)
    line_hit, line_total, branch_hit, branch_total = figure(lines, branches)
    print(f'32-port family: lines {line_hit}/{line_total} {percent(line_hit, line_total):.1f}%, '
          f'branches {branch_hit}/{branch_total} {percent(branch_hit, branch_total):.1f}%')
    status = 0
    if line_total == 0 or percent(line_hit, line_total) < limit or \
            percent(branch_hit, branch_total) < limit:
        print('32-port family: below the limit')
        status = 1
    if not others_path:
        print('32-port only: not counted, the run has no other build')
        return status

    # A line counts as the family's own when no other build has any point on
    # it. Comparing branch points one by one would not do, because Verilator
    # gives one line branch points in one build and none in another.
    other_lines, other_branches = read_info(others_path, rules)
    other_places = set(other_lines) | {key[:2] for key in other_branches}
    other_files = {source for source, _ in other_places}
    only_lines = {key: count for key, count in lines.items() if key not in other_places}
    only_branches = {key: count for key, count in branches.items() if key[:2] not in other_places}
    line_hit, line_total, branch_hit, branch_total = figure(only_lines, only_branches)
    if not line_total and not branch_total:
        print('32-port only: none, another build of the run has points on every line')
        return status
    print(f'32-port only: lines {line_hit}/{line_total} {percent(line_hit, line_total):.1f}%, '
          f'branches {branch_hit}/{branch_total} {percent(branch_hit, branch_total):.1f}%')
    for source, line in sorted(set(only_lines) | {key[:2] for key in only_branches}):
        hit = only_lines.get((source, line), 1) and all(
            count for key, count in only_branches.items() if key[:2] == (source, line))
        note = '' if source in other_files else ', file not in the other builds'
        print(f'  {source}:{line} {"hit" if hit else "MISSED"}{note}')
    if line_total and (percent(line_hit, line_total) < limit or
                       (branch_total and percent(branch_hit, branch_total) < limit)):
        print('32-port only: below the limit')
        status = 1
    return status


def main():
    info, data_dir, exclusion_path, limit, sources, known_path = sys.argv[1:7]
    family_paths = sys.argv[7:9]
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
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for source in sorted(per_file):
        total, hit, branch_total, branch_hit = per_file[source]
        for index, value in enumerate(per_file[source]):
            per_unit[unit_of(source)][index] += value
        print(f'{source:40} {hit:6}/{total:<6} {branch_hit:6}/{branch_total:<6}'
              f' {percent(hit, total):5.1f}% {percent(branch_hit, branch_total):5.1f}%')
    print()
    for unit in sorted(per_unit):
        total, hit, branch_total, branch_hit = per_unit[unit]
        print(f'{"unit " + unit:40} {hit:6}/{total:<6} {branch_hit:6}/{branch_total:<6}'
              f' {percent(hit, total):5.1f}% {percent(branch_hit, branch_total):5.1f}%')

    # RTL files that no coverage test instantiates have no data at all
    unmeasured = []
    for text in open(sources):
        text = text.strip()
        if text.startswith('rtl/') and text.endswith('.v') and text not in per_file and \
                not excluded(rules, text, 0):
            unmeasured.append(text)
    for source in unmeasured:
        print(f'{source:40} not measured, no coverage test instantiates it')

    line_hit, line_total, branch_hit, branch_total = figure(lines, branches)

    # Cover points, with the tests that hit each
    expected = re.findall(r'^\s*(c_\w+)\s*:', open('dv/coverage/lpps_cover_points.sv').read(), re.M)
    points = {name: 0 for name in expected}
    hit_by = collections.defaultdict(list)
    for path in sorted(glob.glob(os.path.join(data_dir, '*.dat'))):
        test = os.path.basename(path)[:-len('.dat')]
        for name, count in read_cover_points(path).items():
            points[name] = points.get(name, 0) + count
            if count:
                hit_by[name].append(test)
    known = read_known(known_path)
    print()
    missed = 0
    for name in expected + sorted(set(points) - set(expected)):
        if points[name]:
            tests = ', '.join(hit_by[name][:4]) + (' ...' if len(hit_by[name]) > 4 else '')
            print(f'HIT    {name} ({points[name]}) in {tests}')
        elif name in known:
            print(f'KNOWN  {name} missed, listed in dv/known_failures.list')
        else:
            print(f'MISSED {name}')
            missed += 1
    hit = sum(1 for count in points.values() if count)
    print(f'cover points: {hit} hit, {len(points) - hit} missed, '
          f'{len(points) - hit - missed} of them known')

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f'coverage: lines {line_hit}/{line_total} {line_percent:.1f}%, '
          f'branches {branch_hit}/{branch_total} {branch_percent:.1f}%, limit {limit:.0f}%')
    status = 0
    if unmeasured:
        print(f'coverage: {len(unmeasured)} RTL files not measured')
        status = 1
    if line_total == 0 or line_percent < limit or branch_percent < limit:
        print('coverage: below the limit')
        status = 1
    if missed:
        print(f'coverage: {missed} cover points missed')
        status = 1
    if family_paths:
        print()
        if family_report(family_paths[0], family_paths[1] if len(family_paths) > 1 else None,
                         rules, limit):
            status = 1
    return status


if __name__ == '__main__':
    sys.exit(main())
