#!/usr/bin/env python3
import sys


def unescape(text):
    return text.replace("\\t", "\t").replace("\\\\", "\\")


def main():
    path, number = sys.argv[1], int(sys.argv[2])
    old, new = unescape(sys.argv[3]), unescape(sys.argv[4])
    with open(path) as source:
        lines = source.read().split("\n")
    if number > len(lines) or lines[number - 1] != old:
        print(f"{path}:{number} does not hold the table's old text", file=sys.stderr)
        return 1
    lines[number - 1] = new
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
