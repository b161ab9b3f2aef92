#!/usr/bin/env python3
"""Compare the memory that two top-level runs of one case wrote, byte for byte."""

import argparse
import sys
from pathlib import Path

WORD_BYTES = 64


def run_passed(folder):
    """The run's own verdict, from the result file that run_tb.sh writes."""
    result = Path(folder) / "result"
    if not result.is_file():
        return False, f"no result in {folder}"
    text = result.read_text().strip()
    return text.startswith("PASS"), text


def written_bytes(path):
    """Fold a write log (address, strobes, data per beat) into the last byte written at
    each address."""
    image = {}
    beats = 0
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 3:
            raise ValueError(f"{path}:{number}: expected address, strobes and data")
        addr, strb, data = (int(field, 16) for field in fields)
        beats += 1
        for byte in range(WORD_BYTES):
            if strb >> byte & 1:
                image[addr + byte] = data >> (8 * byte) & 0xFF
    return image, beats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", nargs=2, required=True, metavar="RUN_FOLDER",
                        help="the two runs' result folders")
    parser.add_argument("--writes", nargs=2, required=True, metavar="WRITE_LOG",
                        help="the two runs' write logs, in the same order")
    args = parser.parse_args()

    # Both runs must have passed against the model on their own
    failed = False
    for folder in args.runs:
        passed, text = run_passed(folder)
        print(f"compare_sizes: run {folder}: {text}")
        failed |= not passed
    if failed:
        print("RESULT: FAIL (a run did not pass)")
        return 1

    # Read both write logs
    images = []
    for path in args.writes:
        if not Path(path).is_file():
            print(f"compare_sizes: no write log {path}")
            print("RESULT: FAIL (missing write log)")
            return 1
        try:
            image, beats = written_bytes(path)
        except ValueError as error:
            print(f"compare_sizes: {error}")
            print("RESULT: FAIL (unreadable write log)")
            return 1
        print(f"compare_sizes: {path}: {beats} write beats, {len(image)} bytes written")
        images.append(image)
    first, second = images
    if not first:
        print("RESULT: FAIL (nothing written)")
        return 1

    # Compare every address either run wrote
    differ = sorted(addr for addr in first.keys() | second.keys()
                    if first.get(addr) != second.get(addr))
    for addr in differ[:20]:
        print(f"compare_sizes: byte {addr:x}: {first.get(addr)} against {second.get(addr)}")
    words = len({addr // WORD_BYTES for addr in first})
    if differ:
        print(f"RESULT: FAIL ({len(differ)} bytes differ)")
        return 1
    print(f"compare_sizes: {len(first)} bytes in {words} words identical")
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
