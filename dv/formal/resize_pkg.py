#!/usr/bin/env python3
"""Write a copy of a package with some of its constants set to proof sizes.

Usage: resize_pkg.py INPUT OUTPUT NAME=VALUE...

Every NAME must be declared exactly once as a localparam of INPUT, so a renamed
constant stops the proof instead of leaving it at full size.
"""

import re
import sys


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    source, target = sys.argv[1], sys.argv[2]
    text = open(source).read()
    for setting in sys.argv[3:]:
        name, value = setting.split("=", 1)
        pattern = re.compile(r"(localparam\s+int\s+unsigned\s+" + name + r"\s*=\s*)[^;]+;")
        text, count = pattern.subn(lambda match: match.group(1) + value + ";", text)
        if count != 1:
            sys.exit(f"resize_pkg: {name} declared {count} times in {source}")
        print(f"resize_pkg: {name} = {value}")
    open(target, "w").write(text)


if __name__ == "__main__":
    main()
