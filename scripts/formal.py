#!/usr/bin/env python3
"""Runs every SymbiYosys job given and passes only if each one ends in PASS."""

import argparse
import os
import re
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", nargs="+")
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    passed = failed = 0
    for job in args.jobs:
        name = os.path.splitext(os.path.basename(job))[0]
        workdir = os.path.abspath(os.path.join(args.build, os.path.basename(os.path.dirname(job)) + "_" + name))
        try:
            # Jobs name their files relative to their own folder.
            result = subprocess.run(["sby", "-f", "--prefix", workdir, os.path.basename(job)],
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                    timeout=args.timeout, cwd=os.path.dirname(os.path.abspath(job)))
            output, code = result.stdout, result.returncode
        except subprocess.TimeoutExpired:
            output, code = "time-out\n", -1
        status = re.findall(r"DONE \((\w+), rc=", output)
        ok = code == 0 and status and all(s == "PASS" for s in status)
        print(f"{'PASS' if ok else 'FAIL'}  {job}  {status[-1] if status else 'no result'}")
        if not ok:
            print("\n".join(output.splitlines()[-15:]))
        passed += bool(ok)
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
