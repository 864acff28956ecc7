#!/usr/bin/env python3
"""Formal proof runner."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
PACKAGE = ROOT / "rtl" / "pkg" / "yr_pkg.sv"


def read_sby(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def proof_kind(sections):
    options = {}
    for line in sections.get("options", []):
        parts = line.split()
        if len(parts) >= 2:
            options[parts[0]] = parts[1]
    mode = options.get("mode", "")
    if mode == "prove":
        return "unbounded", options
    if mode == "bmc":
        if "depth" not in options:
            raise ValueError("a bounded proof must state its depth")
        return f"bounded, depth {options['depth']}", options
    raise ValueError(f"mode '{mode}' is not a proof")


def small_package(sizes, out):
    text = PACKAGE.read_text()
    for name, value in sizes.items():
        pattern = re.compile(r"(localparam\s+int\s+unsigned\s+" + name + r"\s*=\s*)[^;]+;")
        text, count = pattern.subn(r"\g<1>" + value + ";", text)
        # A constant defined in both branches of a size set is replaced in both
        if count == 0:
            raise ValueError(f"package constant {name} not found")
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)


def prepare(sby, build):
    """Write the task file with the proof package in place of yr_pkg when it sets sizes."""
    sections = read_sby(sby)
    kind, _ = proof_kind(sections)
    sizes = {}
    for line in sections.get("sizes", []):
        line = line.split("#")[0].strip()
        if line:
            name, value = line.split("=")
            sizes[name.strip()] = value.strip()
    name = sby.stem
    task = build / f"{name}.sby"
    lines = []
    skip = False
    for line in sby.read_text().splitlines():
        if re.match(r"^\[sizes\]\s*$", line):
            skip = True
            continue
        if skip and re.match(r"^\[\w+\]\s*$", line):
            skip = False
        if not skip:
            lines.append(line)
    text = "\n".join(lines) + "\n"
    if sizes:
        pkg = build / "pkg" / name / "yr_pkg.sv"
        small_package(sizes, pkg)
        text = text.replace("rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv",
                            f"rtl/pkg/yr_pkg.sv {pkg}")
    task.write_text(text)
    return task, kind, sizes


def run_proof(sby, build, limit):
    name = sby.stem
    try:
        task, kind, sizes = prepare(sby, build)
    except (OSError, ValueError) as error:
        print(f"formal: {name}: {error}", flush=True)
        return name, "not run", {}, "ERROR", 0.0
    print(f"formal: start {name}", flush=True)
    workdir = build / name
    log = build / f"{name}.log"
    start = time.monotonic()
    try:
        with log.open("w") as handle:
            proc = subprocess.run(["sby", "-f", "-d", str(workdir), str(task)],
                                  cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=limit, check=False)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = None
    seconds = time.monotonic() - start
    status = "TIMEOUT"
    if code is not None:
        status = "ERROR"
        text = log.read_text()
        match = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
        if match:
            status = match[-1][0]
        if status == "PASS" and code != 0:
            status = "ERROR"
    return name, kind, sizes, status, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--limit", type=int, default=520,
                        help="wall-clock limit of one proof in seconds")
    parser.add_argument("proofs", nargs="*", help="proof names, all when empty")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found")
        return 1

    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    files = sorted((ROOT / "formal").glob("*/*.sby"))
    if args.proofs:
        files = [f for f in files if f.stem in args.proofs]
        missing = set(args.proofs) - {f.stem for f in files}
        if missing:
            print(f"formal: no proof named {', '.join(sorted(missing))}")
            return 1
    if not files:
        print("formal: no proofs found")
        return 1

    start = time.monotonic()
    failed = 0
    print(f"formal: {len(files)} proofs on {args.jobs} jobs, {args.limit} s each at most")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, f, build, args.limit) for f in files]
        for future in concurrent.futures.as_completed(futures):
            name, kind, sizes, status, seconds = future.result()
            verdict = "PASS" if status == "PASS" else "FAIL"
            failed += verdict != "PASS"
            size_note = ""
            if sizes:
                size_note = ", " + " ".join(f"{k}={v}" for k, v in sizes.items())
            detail = "" if status == "PASS" else f" ({status}, see {build / name}.log)"
            print(f"formal: {verdict} {name}: {kind}{size_note}, {seconds:.0f} s{detail}",
                  flush=True)
    print(f"formal: {len(files) - failed} of {len(files)} proofs pass, "
          f"{time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
