#!/usr/bin/env python3
"""Run every SymbiYosys proof and print one line per proof."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent

# Proof name, .sby file, task (empty for a file without tasks)
PROOFS = [
    ("fifo_depth3", "rim_formal_fifo.sby", "depth3"),
    ("fifo_depth4", "rim_formal_fifo.sby", "depth4"),
    ("lbuf_queue_depth2", "rim_formal_lbuf_queue.sby", "depth2"),
    ("lbuf_queue_depth4", "rim_formal_lbuf_queue.sby", "depth4"),
    ("lbuf_queue_depth8", "rim_formal_lbuf_queue.sby", "depth8"),
    ("trk_alloc", "rim_formal_trk_alloc.sby", ""),
    ("snp_holder", "rim_formal_snp_holder.sby", ""),
    ("snp_bound", "rim_formal_snp_bound.sby", ""),
    ("order_trackers2", "rim_formal_order.sby", ""),
    ("order_trackers4", "rim_formal_order_bounded.sby", ""),
]

DONE_PATTERN = re.compile(r"DONE \((\w+), rc=\d+\)")


def sby_settings(path):
    """Return the mode, depth and engine line of a .sby file."""
    mode, depth, engine, section = "", "", "", ""
    for line in path.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if not line or line.startswith("#"):
            continue
        if section == "[options]" and line.startswith("mode "):
            mode = line.split()[1]
        elif section == "[options]" and line.startswith("depth "):
            depth = line.split()[1]
        elif section == "[engines]" and not engine:
            engine = line
    return mode, depth, engine


def run_proof(proof, work, timeout):
    name, sby_file, task = proof
    mode, depth, engine = sby_settings(HERE / sby_file)
    prefix = work / name
    command = ["sby", "-f", "--prefix", str(prefix), sby_file]
    if task:
        command.append(task)
    log_path = work / f"{name}.log"
    start = time.monotonic()
    status = "ERROR"
    with log_path.open("w") as log:
        process = subprocess.Popen(command, cwd=HERE, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            status = "TIMEOUT"
    elapsed = time.monotonic() - start
    if status != "TIMEOUT":
        found = DONE_PATTERN.findall(log_path.read_text())
        status = found[-1] if found else "ERROR"
    # A bounded check that passes proves nothing past its depth
    result = status
    if status == "PASS" and mode == "bmc":
        result = f"PASS bounded {depth}"
    passed = status == "PASS"
    method = f"{mode} {engine}"
    if mode == "prove" and depth:
        method += f" induction depth {depth}"
    line = f"formal: {name:<20} {result:<16} {method}, {elapsed:.0f} s"
    if not passed:
        line += f", log {log_path}"
    return passed, line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    parser.add_argument("proofs", nargs="*", help="proof names, default all")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby is not on PATH")
        return 1

    selected = [proof for proof in PROOFS if not args.proofs or proof[0] in args.proofs]
    unknown = set(args.proofs) - {proof[0] for proof in PROOFS}
    if unknown:
        print(f"formal: no proof named {', '.join(sorted(unknown))}")
        return 1

    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(selected)} proofs, {args.jobs} at a time")

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, proof, work, args.timeout) for proof in selected]
        for future in concurrent.futures.as_completed(futures):
            passed, line = future.result()
            print(line, flush=True)
            failures += 0 if passed else 1

    if failures:
        print(f"formal: {failures} of {len(selected)} proofs failed or were not decided")
        return 1
    print(f"formal: all {len(selected)} proofs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
