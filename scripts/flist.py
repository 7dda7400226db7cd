#!/usr/bin/env python3
"""Expand a Verilator-style file list (with nested -f) into plain paths."""
import sys


def expand(path, out):
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                expand(line[3:].strip(), out)
            elif not line.startswith("-") and line not in out:
                out.append(line)
    return out


if __name__ == "__main__":
    print(" ".join(expand(sys.argv[1], [])))
