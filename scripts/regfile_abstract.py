#!/usr/bin/env python3
"""Register-file abstract with its M4 blockage over the pins."""

import argparse
import re
import sys
from pathlib import Path

# The M4 blockage of the platform's register-file abstracts starts 0.1 um in
# from the pin edge, and the router cannot end a pin wire in that strip
# without a spacing fault. The copy starts the blockage at the edge, as the
# other fakeram abstracts do, so pins are reached from outside the macro.
OBS_M4_RE = re.compile(r"(^\s*OBS\b.*?^\s*LAYER M4 ;\s*^\s*RECT )0\.1( 0 )", re.S | re.M)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source", help="the platform's abstract")
    parser.add_argument("target", help="the copy for the layout")
    args = parser.parse_args()

    text = Path(args.source).read_text()
    widened, count = OBS_M4_RE.subn(r"\g<1>0\g<2>", text)
    if count != 1:
        print(f"regfile abstract: FAILED, {args.source} has {count} M4 blockages starting at 0.1 um, not 1")
        return 1
    Path(args.target).write_text(widened)
    print(f"regfile abstract: {args.target} written with the M4 blockage from the pin edge")
    return 0


if __name__ == "__main__":
    sys.exit(main())
