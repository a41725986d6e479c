#!/usr/bin/env python3
"""List buffers driven by an all-x constant in an RTLIL file; exit 1 if any."""

import re
import sys

found = []
module = cell = None
with open(sys.argv[1]) as handle:
    for line in handle:
        words = line.split()
        if not words:
            continue
        if words[0] == "module":
            module = words[1]
        elif words[0] == "cell":
            cell = words[1] if words[1] == "$buf" else None
        elif words[0] == "end":
            cell = None
        elif cell and words[0] == "connect" and words[1] == "\\A" and re.fullmatch(r"\d+'x+", words[2]):
            found.append(module)
for module in sorted(set(found)):
    print(f"undriven net in {module}")
sys.exit(1 if found else 0)
