#!/usr/bin/env python3
"""Prints how many jobs fit this machine: the cores this process may run on, capped by a cgroup CPU quota."""

import math
import os


def quota():
    try:
        with open("/sys/fs/cgroup/cpu.max") as handle:
            limit, period = handle.read().split()
    except (OSError, ValueError):
        return None
    if limit == "max":
        return None
    return max(1, math.floor(int(limit) / int(period)))


def main():
    cores = len(os.sched_getaffinity(0))
    limit = quota()
    print(min(cores, limit) if limit else cores)


if __name__ == "__main__":
    main()
