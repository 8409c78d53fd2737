"""Print cells and area per submodule instance from a breakdown_<unit>.txt report.

Usage: python3 syn/breakdown.py build/synth/breakdown_u_fft.txt [depth]

Every row counts the instance with everything below it. Instances that differ
only in generate indices are summed into one row with their number, and
"(own)" is the logic of a module outside its submodules.
"""
import re
import sys
from collections import defaultdict
from pathlib import Path

text = Path(sys.argv[1]).read_text(encoding="utf-8")
depth_limit = int(sys.argv[2]) if len(sys.argv) > 2 else 2

local = {}
children = {}
for match in re.finditer(r"^=== (\S+) ===$(.*?)^\s*Chip area for module '\\?([^']*)':\s*([\d.]+)",
                         text, re.M | re.S):
    name, body = match.group(1), match.group(2)
    cells = re.search(r"^\s*(\d+)\s+[\d.E+-]+\s+cells\s*$", body, re.M)
    local[name] = (int(cells.group(1)) if cells else 0, float(match.group(4)))
    children[name] = re.findall(r"^\s*1\s+-\s{2,}(\S+)\s*$", body, re.M)


def total(name):
    """RAM macros are black boxes with no report of their own and count as zero."""
    cells, area = local.get(name, (0, 0.0))
    for child in children.get(name, []):
        child_cells, child_area = total(child)
        cells += child_cells
        area += child_area
    return cells, area


def instance(name):
    """Last path element of a module that slang named after its instance."""
    path = name.split("$", 1)[1] if "$" in name else name
    return re.split(r"\.(?![^\[]*\])", path)[-1]


def show(name, depth):
    groups = defaultdict(list)
    for child in children.get(name, []):
        parent_path = name.split("$", 1)[-1]
        relative = child.split("$", 1)[1][len(parent_path) + 1:]
        groups[re.sub(r"\[\d+\]", "[*]", relative)].append(child)
    if groups:
        cells, area = local[name]
        print(f"{'  ' * depth + '(own)':56s} {'':4s} {cells:9d} {area:10.1f}")
    for label, members in sorted(groups.items()):
        figures = [total(member) for member in members]
        cells = sum(f[0] for f in figures)
        area = sum(f[1] for f in figures)
        count = f"x{len(members)}" if len(members) > 1 else ""
        print(f"{'  ' * depth + label:56s} {count:4s} {cells:9d} {area:10.1f}")
        if depth < depth_limit:
            show(members[0], depth + 1)


top = [name for name in local if not any(name in kids for kids in children.values())][0]
cells, area = total(top)
print(f"{top.split('$', 1)[-1]:56s} {'':4s} {cells:9d} {area:10.1f}")
show(top, 1)
