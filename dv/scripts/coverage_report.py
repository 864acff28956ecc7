#!/usr/bin/env python3
# Coverage report

import argparse
import collections
import pathlib
import subprocess
import sys

LIMIT = 90.0
PLURAL = {"line": "lines", "branch": "branches"}


def parse_args():
    parser = argparse.ArgumentParser(description="Merge the coverage files of the test runs and report")
    parser.add_argument("--out", required=True, help="folder for the merged file and the report")
    parser.add_argument("--exclusions", required=True, help="list of excluded points and missed cover points")
    parser.add_argument("files", nargs="+", help="coverage files that the runs must have written")
    return parser.parse_args()


def read_exclusions(path):
    """Return {(kind, key): reason}; kind is file, line, branch or cover."""
    exclusions = {}
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or fields[0] not in ("file", "line", "branch", "cover"):
            sys.exit(f"coverage: FAIL, {path}:{number} is not 'KIND KEY REASON'")
        exclusions[(fields[0], fields[1])] = fields[2]
    return exclusions


def read_points(path):
    """Sum the counts of every point over its instances."""
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            point = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                     fields.get("o", ""))
            points[point] += int(count)
    return points


def main():
    args = parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Refuse to report on a run that left files out
    missing = [name for name in args.files if not pathlib.Path(name).is_file()]
    if missing:
        for name in missing:
            print(f"coverage: missing {name}")
        print(f"coverage: FAIL, {len(missing)} of {len(args.files)} coverage files are missing")
        return 1

    # Merge the runs
    merged = out / "merged.dat"
    print(f"coverage: merging {len(args.files)} files")
    subprocess.run(["verilator_coverage", "--write", str(merged), *args.files], check=True,
                   stdout=subprocess.DEVNULL)
    points = read_points(merged)
    exclusions = read_exclusions(args.exclusions)

    # Count line and branch points of the shipped RTL, leaving out the macro models
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    excluded = collections.Counter()
    covers = {}
    unhit = []
    for (file, line, column, kind, comment), count in sorted(points.items()):
        if kind == "user":
            name = comment
            covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not file.startswith("rtl/") or file.startswith("rtl/macros/"):
            continue
        if ("file", file) in exclusions or (kind, f"{file}:{line}") in exclusions:
            excluded[kind] += 1
            continue
        per_file[file][kind][1] += 1
        if count > 0:
            per_file[file][kind][0] += 1
        else:
            unhit.append(f"{kind:6} {file}:{line} ({comment})")

    # Check that every exclusion still names something
    status = 0
    files_seen = {key[0] for key in points}
    for kind, key in exclusions:
        if kind == "file" and key not in files_seen:
            print(f"coverage: exclusion of {key} names no measured file")
            status = 1
        if kind == "cover" and key not in covers:
            print(f"coverage: exclusion of cover point {key} names no cover point")
            status = 1

    totals = {kind: [sum(entry[kind][i] for entry in per_file.values()) for i in (0, 1)]
              for kind in ("line", "branch")}
    lines = ["Coverage of the shipped RTL (make coverage)", ""]
    lines.append(f"{'file':44} {'lines':>13} {'branches':>13}")
    for file in sorted(per_file):
        cells = []
        for kind in ("line", "branch"):
            hit, total = per_file[file][kind]
            cells.append(f"{hit:5}/{total:<5} {100.0 * hit / total if total else 100.0:5.1f}%")
        lines.append(f"{file:44} {cells[0]} {cells[1]}")
    lines.append("")
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        lines.append(f"{PLURAL[kind]}: {hit} of {total} points hit, {100.0 * hit / total if total else 0.0:.2f}%, "
                     f"{excluded[kind]} excluded")
    lines.append("")
    lines.append("Cover points")
    missed_unlisted = 0
    for name in sorted(covers):
        count = covers[name]
        if count > 0:
            lines.append(f"  hit    {name} ({count})")
        elif ("cover", name) in exclusions:
            lines.append(f"  missed {name}, listed: {exclusions[('cover', name)]}")
        else:
            lines.append(f"  missed {name}")
            missed_unlisted += 1
    lines.append("")
    lines.append("Points not hit")
    lines.extend(f"  {text}" for text in unhit)
    (out / "report.txt").write_text("\n".join(lines) + "\n")

    # Print the figures and judge them
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        share = 100.0 * hit / total if total else 0.0
        print(f"coverage: {PLURAL[kind]} {hit}/{total} {share:.2f}% (limit {LIMIT:.0f}%)")
        if total == 0 or share < LIMIT:
            status = 1
    hit_covers = sum(1 for count in covers.values() if count > 0)
    print(f"coverage: cover points {hit_covers} of {len(covers)} hit, {missed_unlisted} missed without a listed reason")
    if not covers:
        print("coverage: no cover points in the merged file")
        status = 1
    if missed_unlisted:
        status = 1
    print(f"coverage: report in {out / 'report.txt'}")
    print("coverage: PASS" if status == 0 else "coverage: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
