#!/usr/bin/env python3
"""Blocks of the layout guide against the blocks of the gate."""

import re
import sys
from pathlib import Path


def guide_blocks(guide):
    # Take the first column of the first table under the heading Results
    lines = guide.read_text().splitlines()
    blocks = []
    try:
        start = lines.index("Results") + 2
    except ValueError:
        return None
    borders = 0
    for line in lines[start:]:
        if line.startswith("====="):
            borders += 1
            if borders == 3:
                break
            continue
        if borders == 2:
            match = re.match(r"``(pgn_\w+)``", line)
            if match:
                blocks.append(match.group(1))
    return blocks


def main():
    if len(sys.argv) < 3:
        print("usage: units.py GUIDE GATE BLOCK...")
        sys.exit(2)
    guide = Path(sys.argv[1])
    gate = sys.argv[2]
    listed = sys.argv[3:]

    # Refuse a guide whose table cannot be read
    blocks = guide_blocks(guide) if guide.is_file() else None
    if not blocks:
        print(f"{gate}: FAIL, no table of blocks under Results in {guide}")
        sys.exit(1)

    # Fail on every block of the guide that the gate leaves out
    missing = [block for block in blocks if block not in listed]
    extra = [block for block in listed if block not in blocks]
    print(f"{gate}: {len(blocks)} blocks in {guide}, {len(listed)} in the gate")
    if extra:
        print(f"{gate}: blocks not in the guide: {' '.join(extra)}")
    if missing:
        print(f"{gate}: FAIL, the gate leaves out {' '.join(missing)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
