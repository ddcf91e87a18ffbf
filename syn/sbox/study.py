#!/usr/bin/env python3
"""S-box study summary: area and worst slack of each realization."""

import argparse
import re
import sys


def read_summary(path):
    area = None
    slack = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("area:"):
                numbers = re.findall(r"[-+]?\d+(?:\.\d+)?", line.split(":", 1)[1].split("':")[-1])
                if numbers:
                    area = float(numbers[-1])
            elif line.startswith("worst setup slack"):
                slack = float(line.rsplit(":", 1)[1])
    if area is None or slack is None:
        raise ValueError(f"{path}: area or worst slack missing")
    return area, slack


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--shipped", required=True, help="realization shipped in the RTL")
    parser.add_argument("--out", required=True, help="study table to write")
    parser.add_argument("results", nargs="+", help="NAME=SUMMARY of each synthesis run")
    args = parser.parse_args()

    rows = []
    for item in args.results:
        name, path = item.split("=", 1)
        print(f"sbox-study: reading {name} from {path}")
        try:
            area, slack = read_summary(path)
        except (OSError, ValueError) as error:
            print(f"sbox-study: FAILED, {error}")
            return 1
        rows.append((name, area, slack))

    # Pick the smallest stage that meets the clock
    meeting = [row for row in rows if row[2] >= 0.0]
    choice = min(meeting, key=lambda row: row[1])[0] if meeting else None

    lines = [f"{'realization':<12} {'area_um2':>10} {'worst_slack_ps':>15}  meets"]
    for name, area, slack in rows:
        lines.append(f"{name:<12} {area:>10.1f} {slack:>15.1f}  {'yes' if slack >= 0.0 else 'no'}")
    lines.append(f"smallest meeting timing: {choice}")
    lines.append(f"shipped: {args.shipped}")
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))

    if choice != args.shipped:
        print("sbox-study: FAILED, the shipped S-box is not the smallest that meets timing")
        return 1
    print("sbox-study: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
