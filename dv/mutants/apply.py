#!/usr/bin/env python3
import sys


def main():
    path, recorded, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    # rows are found by text, since edits above them move their lines
    matches = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    # exit 3 when the text is gone, 4 when two matches are equally near
    if not matches:
        return 3
    matches.sort(key=lambda number: abs(number - recorded))
    if len(matches) > 1 and abs(matches[0] - recorded) == abs(matches[1] - recorded):
        return 4
    number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(number)
    return 0


if __name__ == "__main__":
    sys.exit(main())
