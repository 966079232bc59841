#!/usr/bin/env python3
import sys

GONE = 3


def unescape(text):
    return text.replace("\\t", "\t").replace("\\\\", "\\")


def main():
    path, number = sys.argv[1], int(sys.argv[2])
    old, new = unescape(sys.argv[3]), unescape(sys.argv[4])
    with open(path) as source:
        lines = source.read().split("\n")

    # LOCATE THE OLD TEXT
    # The row's own line number wins. A line that moved is taken only where
    # its whole text occurs exactly once in the file, because a second copy
    # would leave the mutant ambiguous.
    if number <= len(lines) and lines[number - 1] == old:
        index = number - 1
    else:
        places = [k for k, line in enumerate(lines) if line == old]
        if len(places) != 1:
            reason = "not found" if not places else f"found on {len(places)} lines"
            print(f"{path}:{number} old text {reason}", file=sys.stderr)
            return GONE
        index = places[0]
        print(f"moved from line {number} to line {index + 1}")

    lines[index] = new
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
