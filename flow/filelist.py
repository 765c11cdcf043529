#!/usr/bin/env python3
"""Print the sources and defines of a file list, with nested lists expanded."""
import sys
from pathlib import Path


def expand(path, seen, out):
    for line in Path(path).read_text().split("\n"):
        entry = line.split("//")[0].strip()
        if not entry or entry.startswith("+incdir+"):
            continue
        if entry.startswith("-f"):
            expand(entry[2:].strip(), seen, out)
        elif entry.startswith("+define+"):
            for define in entry[len("+define+"):].split("+"):
                if define and "+define+" + define not in seen:
                    seen.add("+define+" + define)
                    out.append("+define+" + define)
        elif entry.startswith(("+", "-")):
            raise ValueError("%s: unknown entry '%s'" % (path, entry))
        elif entry not in seen:
            seen.add(entry)
            out.append(entry)


def main():
    if len(sys.argv) != 2:
        print("usage: filelist.py LIST.f", file=sys.stderr)
        return 2
    out = []
    expand(sys.argv[1], set(), out)
    print(" ".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
