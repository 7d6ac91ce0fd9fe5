#!/usr/bin/env python3
"""Run the go-back-n buffer proofs on copies of the RTL with one fault each.

Every fault is a deliberate test bug. It is applied to a copy in the build
folder by one text substitution, never to the design. A fault counts as
caught only when the proof on its copy ends in anything but a pass and the
property named for it is among the failed assertions.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

# name, file, text of the design, faulty text, proof task, property expected to fail
FAULTS = [
    ("completion_at_wrap", "rtl/arq/mg_arq_tx.sv",
     "buf_id: seq_table_q[seq_slot(state_q.vc)].buf_id,",
     "buf_id: seq_table_q[seq_slot((state_q.vc == '1) ? state_q.vc - 1'b1 : state_q.vc)].buf_id,",
     "buffers", "buffer_not_doubled"),
    ("release_loses_accept", "rtl/arq/mg_arq_xfer.sv",
     "op_d[b] = (op_d[b] == XOP_ACCEPT) ? XOP_DROP : XOP_RX_FREE;",
     "op_d[b] = (op_d[b] == XOP_ACCEPT) ? XOP_NONE : XOP_RX_FREE;",
     "buffers", "buffer_not_lost"),
    ("end_frees_handed", "rtl/arq/mg_arq_rx.sv",
     "if (held[k] && !(offset[k] == '0 && head_busy)) rel_rx[k] = 1'b1;",
     "if (held[k]) rel_rx[k] = 1'b1;",
     "buffers", "buffer_not_doubled"),
    ("exp_offer_while_full", "rtl/arq/mg_arq_tx.sv",
     "&& !state_q.exp_sent;",
     ";",
     "lost_exp", "buffer_not_lost"),
]

FAILED = re.compile(r"failed assertion \S*?\.?\\?(?:u_dut\.u_props\.)?(\w+) at")


def run_fault(fault, build, limit):
    name, path, good, bad, task, expected = fault
    root = os.path.join(build, "faults", name)
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for folder in ("rtl", "formal"):
        shutil.copytree(folder, os.path.join(root, folder))

    # Apply the fault to the copy
    target = os.path.join(root, path)
    text = open(target).read()
    if text.count(good) != 1:
        return name, "not applied", f"{path} holds the text {text.count(good)} times"
    open(target, "w").write(text.replace(good, bad))

    # Run the proof on the copy
    work = os.path.join(root, "proof")
    try:
        result = subprocess.run(["sby", "-f", "formal/mg_arq.sby", task, "-d", "proof"], cwd=root,
                                capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return name, "time-out", f"no answer within {limit} s"
    log = result.stdout + result.stderr
    open(work + ".log", "w").write(log)
    status = "no result"
    status_file = os.path.join(work, "status")
    if os.path.exists(status_file):
        status = open(status_file).read().split()[0]
    failed = sorted(set(FAILED.findall(log)))
    if status == "PASS":
        return name, "missed", f"{task} passes on the faulty copy"
    if status not in ("FAIL", "UNKNOWN"):
        return name, "no result", f"{task} ended in {status}, see {work}.log"
    if expected not in failed:
        return name, "other", f"{task} {status}, failed {' '.join(failed) or 'nothing named'}"
    return name, "caught", f"{task} {status}, failed {' '.join(failed)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--limit", type=int, default=900)
    args = parser.parse_args()

    caught = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(run_fault, fault, args.build, args.limit) for fault in FAULTS]
        for job in concurrent.futures.as_completed(jobs):
            name, outcome, detail = job.result()
            print(f"fault {name}: {outcome} ({detail})", flush=True)
            caught += outcome == "caught"
    print(f"{caught} of {len(FAULTS)} faults caught")
    return 0 if caught == len(FAULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
