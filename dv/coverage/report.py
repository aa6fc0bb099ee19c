#!/usr/bin/env python3
# ============================================================================
# report.py : coverage summary, exclusions and cover point check
# ============================================================================

import argparse
import glob
import os
import re
import sys


spans = {}
bins = {}


def read_points(path):
    points = {}
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)

            # Cover group bins are merged over instances by their path.
            if fields.get("t") == "covergroup":
                bins[fields.get("h", "")] = bins.get(fields.get("h", ""), 0) + int(count)
                continue

            if not fields.get("f"):
                continue
            name = os.path.relpath(fields["f"])
            if not name.startswith("rtl/"):
                continue
            kind = fields.get("t", "")
            if kind not in ("line", "branch", "user"):
                continue

            # Instances and parameter sets of one module share a source point.
            where = (name, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
            points[where] = points.get(where, 0) + int(count)
            spans.setdefault(where, set()).update(expand(fields.get("S", ""), where[1]))
    return points


def expand(text, first):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                rows.append([cell.strip() for cell in text.rstrip("\n").split("\t")])
    return rows


sources = {}


def source_line(name, number):
    if name not in sources:
        with open(name, encoding="latin-1") as handle:
            sources[name] = handle.read().split("\n")
    lines = sources[name]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    points = read_points(args.data)
    rules = read_table(args.exclude)
    for rule in rules:
        if len(rule) < 3 or not rule[2]:
            print(f"FAIL: exclusion without a reason: {rule}")
            return 1

    # Exclusions
    excluded = {}
    used = set()
    for where in points:
        name, number, _, _, _ = where
        text = source_line(name, number) + "\n" + source_line(name, number + 1)
        for index, (file_glob, pattern, _) in enumerate(rules):
            if glob.fnmatch.fnmatch(name, file_glob) and re.search(pattern, text, re.M):
                excluded[where] = index
                used.add(index)
                break
    for index, rule in enumerate(rules):
        if index not in used:
            print(f"note: exclusion matches nothing: {rule[0]} {rule[1]}")

    # Per-file table
    files = sorted({where[0] for where in points})
    totals = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'excl':>5s}")
    for name in files:
        row = {"line": [0, 0], "branch": [0, 0]}
        skipped = 0
        attached = {}
        for where, count in points.items():
            if where[0] != name or where[3] == "user":
                continue
            if where in excluded:
                skipped += 1
                continue
            for number in spans[where]:
                attached[number] = attached.get(number, True) and count > 0
            if where[3] == "branch":
                row["branch"][1] += 1
                row["branch"][0] += count > 0
        row["line"] = [sum(attached.values()), len(attached)]
        cells = []
        for kind in ("line", "branch"):
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            percent = 100.0 * hit / total if total else 100.0
            cells.append(f"{hit:6d}/{total:<6d} {percent:6.1f}")
        print(f"{name:28s} {cells[0]} {cells[1]} {skipped:5d}")
    for name in sorted(glob.glob("rtl/*.sv")):
        if name not in files:
            print(f"{name:28s} no line or branch point")
    hit = totals["line"][0] + totals["branch"][0]
    total = totals["line"][1] + totals["branch"][1]
    overall = 100.0 * hit / total if total else 0.0
    for kind in ("line", "branch"):
        part = totals[kind]
        print(f"total {'source lines' if kind == 'line' else 'branch points'}: {part[0]}/{part[1]} "
              f"{100.0 * part[0] / part[1] if part[1] else 0.0:.1f}%")
    print(f"total lines and branches: {hit}/{total} {overall:.1f}% (threshold {args.min:g}%)")

    # Uncovered points
    with open(os.path.join(os.path.dirname(args.data), "uncovered.txt"), "w") as handle:
        for where in sorted(points):
            if points[where] == 0 and where not in excluded and where[3] != "user":
                name, number, column, kind, label = where
                handle.write(f"{name}:{number}:{column} {kind} {label}: "
                             f"{source_line(name, number).strip()}\n")

    # Cover points
    missed = 0
    claimed = set()
    for row in read_table(args.points):
        name, kind, where, pattern, minimum = row[:5]
        gap = row[5] if len(row) > 5 else ""
        count = 0
        detail = ""
        if kind == "bins":
            chosen = sorted(path for path in bins
                            if path.startswith(where + ".") and
                            re.fullmatch(pattern, path[len(where) + 1:]))
            claimed.update(chosen)
            short = [path[len(where) + 1:] for path in chosen if bins[path] < int(minimum)]
            count = len(chosen) - len(short)
            hit = bool(chosen) and not short
            detail = f"{count} of {len(chosen)} bins" + (f", missing {' '.join(short)}" if short else "")
        elif kind == "log":
            for log in sorted(glob.glob(os.path.join(args.logs, where))):
                with open(log, errors="replace") as handle:
                    for text in handle:
                        match = re.search(pattern, text)
                        if match:
                            count = max(count, int(match.group(1))) if match.groups() else count + 1
            hit = count >= int(minimum)
            detail = str(count)
        elif kind == "rtl":
            for point, value in points.items():
                if point[0] == where and any(re.search(pattern, source_line(where, number))
                                             for number in spans[point]):
                    count = max(count, value)
            hit = count >= int(minimum)
            detail = str(count)
        else:
            print(f"FAIL: cover point {name} has unknown kind {kind}")
            missed += 1
            continue
        if hit:
            state = "hit"
        elif gap:
            state = "GAP"
            detail += f" ({gap})"
        else:
            state = "MISSED"
            missed += 1
        print(f"cover {name:28s} {state:6s} {detail}")

    for path in sorted(set(bins) - claimed):
        print(f"FAIL: cover group bin {path} belongs to no cover point")
        missed += 1

    if overall < args.min:
        print(f"FAIL: coverage {overall:.1f}% below {args.min:g}%")
        return 1
    if missed:
        print(f"FAIL: {missed} cover points missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
