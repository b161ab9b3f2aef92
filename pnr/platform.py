#!/usr/bin/env python3
"""Platform copy for layout."""

# The register file fakeregfile_128x64 starts its M4 power stripes 0.048 um from
# its pin edge, but its M4 obstruction leaves the strip up to 0.1 um from each
# edge open. The router then runs wires into that strip beside the stripe ends.
# The copy draws the M4 obstruction over the whole macro, as the platform's RAM
# macros with the same stripes do. It hides no shape of the macro, because every
# shape in the strip (the pins and the stripe ends) lies under the obstruction
# and the pins are still reached from outside the edge.

import re
import shutil
import sys
from pathlib import Path

MACROS = ("fakeregfile_128x64",)
LAYER = "M4"


def fail(message):
    print(f"pnr-platform: FAIL {message}")
    sys.exit(1)


def widen_obstruction(lef, macro):
    text = lef.read_text()

    # Read the macro's size
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, re.M)
    if not size:
        fail(f"no SIZE in {lef}")
    width, height = size.group(1), size.group(2)

    # Find the layer's one rectangle in the obstruction
    obstruction = re.search(r"^\s*OBS\b(.*?)^\s*END\b", text, re.M | re.S)
    if not obstruction:
        fail(f"no OBS in {lef}")
    body = obstruction.group(1)
    layer = re.search(rf"LAYER\s+{LAYER}\s*;\s*RECT\s+([^;]+);", body)
    if not layer:
        fail(f"no {LAYER} rectangle in the OBS of {lef}")
    old = layer.group(1).split()
    new = ["0", "0", width, height]
    print(f"pnr-platform: {macro} {LAYER} obstruction {' '.join(old)} -> {' '.join(new)}")

    # Replace it with the full macro
    start = obstruction.start(1) + layer.start(1)
    end = obstruction.start(1) + layer.end(1)
    lef.write_text(text[:start] + " ".join(new) + " " + text[end:])


def main():
    if len(sys.argv) != 3:
        print("usage: platform.py PLATFORM_DIR COPY_DIR")
        sys.exit(2)
    source = Path(sys.argv[1])
    copy = Path(sys.argv[2])
    if not (source / "config.mk").is_file():
        fail(f"no platform at {source}")

    # Copy the platform whole, then edit the copy
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(source, copy, symlinks=True)
    for macro in MACROS:
        lef = copy / "lef" / f"{macro}.lef"
        if not lef.is_file():
            fail(f"no LEF of {macro}")
        widen_obstruction(lef, macro)
    print(f"pnr-platform: copy in {copy}")


if __name__ == "__main__":
    main()
