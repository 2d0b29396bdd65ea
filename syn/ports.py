#!/usr/bin/env python3
"""Black box ports against its timing model"""

import re
import sys

DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:signed\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;")


def ports(path, module):
    found = {}
    inside = False
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not inside:
                if len(words) > 1 and words[0] == "module" and words[1].split("(")[0].lstrip("\\") == module:
                    inside = True
                continue
            if words and words[0] == "endmodule":
                break
            match = DECLARATION.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                found[name.lstrip("\\")] = (direction, width)
    return found if inside else None


def main():
    box_file, box_name, model_file, model_name = sys.argv[1:5]

    # Read both port lists
    box = ports(box_file, box_name)
    model = ports(model_file, model_name)
    if box is None or model is None:
        print(f"no module {box_name} in {box_file} or {model_name} in {model_file}")
        sys.exit(1)

    # Compare names, directions and widths
    differences = sorted(set(box.items()) ^ set(model.items()))
    for name, (direction, width) in differences:
        side = "black box" if box.get(name) == (direction, width) else "model"
        print(f"{side} {box_name}: {direction} {name} of {width} bits")
    if differences or not box:
        sys.exit(1)
    print(f"black box {box_name}: {len(box)} ports equal to {model_name}")


main()
