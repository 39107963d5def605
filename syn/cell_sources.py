#!/usr/bin/env python3
import re
import sys
from collections import defaultdict

# Rough two-input gate equivalents of a word-level cell.
def cost(kind, params):
    width = params.get("WIDTH", params.get("Y_WIDTH", 1))
    a = params.get("A_WIDTH", width)
    b = params.get("B_WIDTH", 0)
    if kind in ("$mux",):
        return width
    if kind == "$pmux":
        return width * params.get("S_WIDTH", 1)
    if kind == "$bmux":
        return width * (2 ** params.get("S_WIDTH", 1) - 1)
    if kind == "$demux":
        return width * 2 ** params.get("S_WIDTH", 1)
    if kind in ("$shift", "$shiftx", "$shl", "$shr", "$sshl", "$sshr"):
        return params.get("Y_WIDTH", 1) * max(b, 1)
    if kind in ("$eq", "$ne", "$eqx", "$nex"):
        return max(a, b)
    if kind in ("$lt", "$le", "$gt", "$ge"):
        return 2 * max(a, b)
    if kind in ("$add", "$sub", "$alu", "$neg"):
        return 5 * params.get("Y_WIDTH", 1)
    if kind == "$mul":
        return 6 * a * max(b, 1)
    if kind.startswith("$reduce_") or kind in ("$logic_not",):
        return a
    if kind in ("$logic_and", "$logic_or"):
        return a + b
    if "dff" in kind or "dlatch" in kind:
        return 0
    return params.get("Y_WIDTH", width)


def flops(kind, params):
    if "dff" in kind or "dlatch" in kind:
        return params.get("WIDTH", 1)
    return 0


def main():
    path = sys.argv[1]
    rows = int(sys.argv[2]) if len(sys.argv) > 2 else 40
    by_line = defaultdict(lambda: [0, 0, 0, defaultdict(int)])
    src = ""
    kind = None
    params = {}

    def close():
        if kind is None:
            return
        line = re.sub(r"^.*/", "", src.split("|")[0])
        line = re.sub(r"\.\d+-\d+\.\d+$", "", line) or "(no source)"
        entry = by_line[line]
        entry[0] += 1
        entry[1] += 1 if kind.startswith("$_") else cost(kind, params)
        entry[2] += flops(kind, params) if not kind.startswith("$_") else ("DFF" in kind)
        entry[3][kind] += 1

    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("attribute \\src "):
                src = text.split(" ", 2)[2].strip('"')
            elif text.startswith("cell "):
                close()
                kind = text.split()[1]
                params = {}
            elif text.startswith("parameter ") and kind is not None:
                parts = text.split()
                if len(parts) == 3 and re.fullmatch(r"-?\d+", parts[2]):
                    params[parts[1].lstrip("\\")] = int(parts[2])
            elif text == "end" and kind is not None:
                close()
                kind = None
                src = ""
            elif text.startswith("wire ") or text.startswith("module "):
                src = ""
    total = [sum(e[i] for e in by_line.values()) for i in range(3)]
    print(f"{'source':40} {'cells':>9} {'gates':>10} {'share':>6} {'flops':>7}  kinds")
    for line, entry in sorted(by_line.items(), key=lambda item: -item[1][1])[:rows]:
        kinds = ", ".join(f"{k} {n}" for k, n in sorted(entry[3].items(), key=lambda i: -i[1])[:3])
        share = 100.0 * entry[1] / max(total[1], 1)
        print(f"{line:40} {entry[0]:9} {entry[1]:10} {share:5.1f}% {entry[2]:7}  {kinds}")
    print(f"{'total':40} {total[0]:9} {total[1]:10} {100.0:5.1f}% {total[2]:7}")


if __name__ == "__main__":
    main()
