#!/usr/bin/env python3
# =============================================================================
# unit_netlist.py : one routed unit in place, other units boxed
# =============================================================================

import argparse
import re
import sys

MODULE_START = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)", re.MULTILINE)
MODULE_END = re.compile(r"^endmodule\b.*$", re.MULTILINE)
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+ |[A-Za-z_][\w$]*)(\s*\()",
                      re.MULTILINE)


def split_modules(text):
    """Return the modules of a netlist by name, each with its whole text."""
    modules = {}
    for start in MODULE_START.finditer(text):
        end = MODULE_END.search(text, start.end())
        if end is None:
            raise ValueError(f"module {start.group(1)} has no endmodule")
        modules[start.group(1)] = text[start.start():end.end()]
    return modules


def box_names(path):
    """Map each unit to the name of its box in the reference."""
    with open(path, encoding="utf-8") as handle:
        names = MODULE_START.findall(handle.read())
    boxes = {}
    for name in names:
        unit = name.split("__")[0]
        if unit in boxes:
            raise ValueError(f"{path}: two boxes for {unit}")
        boxes[unit] = name
    return boxes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="routed netlist with the units as modules")
    parser.add_argument("boxes", help="box file of the reference")
    parser.add_argument("top", help="top module")
    parser.add_argument("output", help="netlist to write")
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as handle:
        modules = split_modules(handle.read())
    boxes = box_names(args.boxes)
    if args.top not in modules:
        print(f"unit_netlist: no module {args.top} in {args.netlist}", file=sys.stderr)
        return 1
    missing = sorted(unit for unit in boxes if unit not in modules)
    if missing:
        print(f"unit_netlist: boxed units not in the netlist: {' '.join(missing)}",
              file=sys.stderr)
        return 1

    # Instances of a boxed unit take the name of its box
    renamed = {unit: 0 for unit in boxes}

    def rename(match):
        kind = match.group(2)
        if kind not in boxes:
            return match.group(0)
        renamed[kind] += 1
        return match.group(1) + boxes[kind] + match.group(3) + match.group(4) + match.group(5)

    top_text = INSTANCE.sub(rename, modules[args.top])
    unplaced = sorted(unit for unit, count in renamed.items() if count != 1)
    if unplaced:
        print(f"unit_netlist: not one instance each: {' '.join(unplaced)}", file=sys.stderr)
        return 1

    # The top and every unit left in place, without the boxed units
    kept = [top_text] + [text for name, text in modules.items()
                         if name != args.top and name not in boxes]
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write("\n\n".join(kept) + "\n")
    print(f"unit_netlist: {args.output}: {len(kept)} modules, "
          f"{len(boxes)} units boxed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
