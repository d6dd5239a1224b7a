#!/usr/bin/env python3
"""Bluefish-MCD committed table check"""

import sys

import gen_tables
from params import ROOT


def stale_tables():
    """Generated files whose committed text differs from a fresh run."""
    stale = []
    for path, text in gen_tables.outputs().items():
        name = path.relative_to(ROOT)
        if not path.exists():
            print(f"{name}: missing", flush=True)
            stale.append(name)
        elif path.read_text() != text:
            print(f"{name}: differs from a fresh run of {gen_tables.SCRIPT}", flush=True)
            stale.append(name)
        else:
            print(f"{name}: up to date", flush=True)
    return stale


def main():
    if stale_tables():
        print(f"run python3 {gen_tables.SCRIPT} and commit the result")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
