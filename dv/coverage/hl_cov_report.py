#!/usr/bin/env python3

import argparse
import collections
import re
import sys


def read_file_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(('+', '-', '//')):
                files.append(line)
    return files


def read_info(path):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith('SF:'):
                current = text[3:]
            elif text.startswith('DA:'):
                number, count = text[3:].split(',')[:2]
                lines[current][int(number)] = lines[current].get(int(number), 0) + int(count)
            elif text.startswith('BRDA:'):
                number, _, label, count = text[5:].split(',')
                if label == 'block':
                    continue
                # every instance and parameter set repeats a branch, so a branch is one arm
                # kind on one line, taken when any instance took it
                key = (int(number), label)
                branches[current][key] = branches[current].get(key, 0) + int(count)
            elif text == 'end_of_record':
                current = None
            elif text and not text.startswith(('TN:', 'BRF:', 'BRH:', 'LF:', 'LH:')):
                raise SystemExit(f'cannot read {path}: {text}')
    return lines, branches


def read_bins(path):
    bins = {}
    with open(path) as handle:
        for text in handle:
            if not text.startswith('C '):
                continue
            key, count = text[2:].rstrip('\n').rsplit(' ', 1)
            fields = dict(item.split('\x02', 1) for item in key.strip("'").split('\x01') if item)
            if fields.get('t') != 'covergroup':
                continue
            name = fields['h']
            where = f"{fields['f']}:{fields['l']}"
            bins[name] = (bins.get(name, (0, where))[0] + int(count), where)
    return bins


def read_exclusions(path):
    excluded = collections.defaultdict(list)
    with open(path) as handle:
        for text in handle:
            if not text.strip() or text.startswith('#'):
                continue
            path_name, function, reason = text.rstrip('\n').split('\t')
            first = last = None
            with open(path_name) as source:
                for number, line in enumerate(source, 1):
                    words = line.replace('(', ' ').replace(';', ' ').split()
                    if first is None and 'function' in words and function in words:
                        first = number
                    elif first is not None and 'endfunction' in words:
                        last = number
                        break
            if last is None:
                raise SystemExit(f'exclusion: no function {function} in {path_name}')
            excluded[path_name].append((first, last, function, reason))
    return excluded


def read_unreachable(path):
    unreachable = {}
    problems = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith('#'):
                continue
            fields = text.rstrip('\n').split('\t')
            if len(fields) != 2 or not fields[0].strip() or not fields[1].strip():
                problems.append(f'{path}:{number} is not a bin and a reason separated by a tab')
            elif fields[0] in unreachable:
                problems.append(f'{path}:{number} lists {fields[0]} again')
            else:
                unreachable[fields[0]] = fields[1]
    return unreachable, problems


# covergroups named in the first column of the tables of the plan's Cover points section
def read_plan_groups(path):
    groups = []
    section = None
    previous = ''
    with open(path) as handle:
        for text in handle:
            text = text.rstrip('\n')
            if text and set(text) <= set('=-~') and previous.strip():
                section = previous.strip()
            previous = text
            match = re.match(r'\s*\* - ``(cg_\w+)``', text)
            if section == 'Cover points' and match and match.group(1) not in groups:
                groups.append(match.group(1))
    return groups


def has_processes(path):
    with open(path) as source:
        words = ' '.join(line.split('//')[0] for line in source).split()
    return any(word in ('always', 'always_ff', 'always_comb', 'initial', 'function', 'task')
               for word in words)


def ranges(numbers):
    result = []
    for number in sorted(numbers):
        if result and number - result[-1][1] <= 3:
            result[-1][1] = number
        else:
            result.append([number, number])
    return result


def percent(hit, found):
    return 100.0 * hit / found if found else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--info', required=True)
    parser.add_argument('--dat', required=True)
    parser.add_argument('--files', required=True)
    parser.add_argument('--exclude', required=True)
    parser.add_argument('--unreachable', required=True)
    parser.add_argument('--plan', required=True)
    parser.add_argument('--target', type=float, required=True)
    parser.add_argument('--gaps', type=int, default=3)
    args = parser.parse_args()

    files = read_file_list(args.files)
    lines, branches = read_info(args.info)
    excluded = read_exclusions(args.exclude)
    failed = False

    for path, entries in excluded.items():
        for first, last, function, reason in entries:
            points = [number for number in lines.get(path, {}) if first <= number <= last]
            if not points:
                print(f'FAIL exclusion of {function} in {path} removes no line')
                failed = True
            for number in points:
                del lines[path][number]
            for key in [key for key in branches.get(path, {}) if first <= key[0] <= last]:
                del branches[path][key]
            print(f'excluded {path} {first}-{last} ({function}): {reason}')
    print()

    print(f"{'file':32} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    line_total = [0, 0]
    branch_total = [0, 0]
    gaps = {}
    for path in files:
        if path not in lines:
            if has_processes(path):
                print(f'{path:32} no coverage data')
                failed = True
            else:
                print(f'{path:32} no process, no coverage point')
            continue
        line_hit = sum(1 for count in lines[path].values() if count)
        line_found = len(lines[path])
        branch_hit = sum(1 for count in branches[path].values() if count)
        branch_found = len(branches[path])
        line_total[0] += line_hit
        line_total[1] += line_found
        branch_total[0] += branch_hit
        branch_total[1] += branch_found
        print(f'{path:32} {line_hit:>7}/{line_found:<7} {percent(line_hit, line_found):6.1f} '
              f'{branch_hit:>7}/{branch_found:<7} {percent(branch_hit, branch_found):6.1f}')
        missed = [number for number, count in lines[path].items() if not count]
        missed += [number for (number, _), count in branches[path].items() if not count]
        gaps[path] = ranges(set(missed))

    line_percent = percent(*line_total)
    branch_percent = percent(*branch_total)
    print(f"{'total':32} {line_total[0]:>7}/{line_total[1]:<7} {line_percent:6.1f} "
          f'{branch_total[0]:>7}/{branch_total[1]:<7} {branch_percent:6.1f}')

    print()
    print('largest uncovered line ranges')
    for path in files:
        widest = sorted(gaps.get(path, []), key=lambda item: item[0] - item[1])[:args.gaps]
        if widest:
            text = ', '.join(f'{first}-{last}' if last > first else f'{first}'
                             for first, last in sorted(widest))
            print(f'{path:32} {text}')

    bins = read_bins(args.dat)
    unreachable, problems = read_unreachable(args.unreachable)
    groups = read_plan_groups(args.plan)
    print()
    for problem in problems:
        print(f'FAIL {problem}')
        failed = True
    if not groups:
        print(f'FAIL no covergroup found under Cover points in {args.plan}')
        failed = True
    if not bins:
        print('FAIL no cover bins in the data')
        failed = True
    else:
        for group in groups:
            if not any(name.split('.')[0] == group for name in bins):
                print(f'FAIL covergroup {group} of the test plan has no bin in the data')
                failed = True
        for name in sorted(unreachable):
            if name not in bins:
                print(f'FAIL {name} is listed as unreachable and is no bin of the data')
                failed = True
            elif bins[name][0]:
                print(f'FAIL {name} is listed as unreachable and was hit {bins[name][0]} times')
                failed = True
        never = sorted(name for name, (count, _) in bins.items() if not count)
        print(f'cover bins hit: {len(bins) - len(never)} of {len(bins)}')
        for name in never:
            if name in unreachable:
                print(f'unreachable {name} ({bins[name][1]}): {unreachable[name]}')
            else:
                print(f'FAIL never hit {name} ({bins[name][1]})')
                failed = True

    print()
    for name, value in (('lines', line_percent), ('branches', branch_percent)):
        if value < args.target:
            print(f'FAIL {name} {value:.1f}% under {args.target:g}%')
            failed = True
    print('coverage ' + ('FAILED' if failed else 'PASSED'))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
