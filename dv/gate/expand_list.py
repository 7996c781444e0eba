#!/usr/bin/env python3
"""Expand a file list and leave out the named source files."""

import os
import sys


def expand(path, dropped):
    files = []
    with open(path) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        if words[index] == "-f":
            files += expand(words[index + 1], dropped)
            index += 2
            continue
        if os.path.basename(words[index]) not in dropped:
            files.append(words[index])
        index += 1
    return files


def main():
    dropped = set(sys.argv[2:])
    files = expand(sys.argv[1], dropped)
    missing = dropped - {os.path.basename(name) for name in expand(sys.argv[1], set())}
    if missing:
        sys.exit("expand_list: not in the file list: " + " ".join(sorted(missing)))
    print("\n".join(files))


if __name__ == "__main__":
    main()
