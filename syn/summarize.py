"""Print cell count, area and worst slack per unit of a synthesis run."""
import re
import sys
from pathlib import Path

folder = Path(sys.argv[1])
timing = (folder / "timing.log").read_text(encoding="utf-8")

lines = []
total_cells = 0
total_area = 0.0
for stat_file in sorted(folder.glob("stat_*.txt")):
    unit = stat_file.stem[len("stat_"):]
    stat = stat_file.read_text(encoding="utf-8")
    cells = re.findall(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?cells\s*$", stat, re.M)
    area = re.findall(r"Chip area for (?:top )?module '\\?[^']*':\s*([\d.]+)", stat)
    count = int(cells[-1]) if cells else 0
    size = float(area[-1]) if area else 0.0
    total_cells += count
    total_area += size
    lines.append(f"unit {unit:20s} cells {count:8d} area_um2 {size:12.1f}")
lines.append(f"total {'':19s} cells {total_cells:8d} area_um2 {total_area:12.1f}")
macros = (folder / "macros.txt").read_text(encoding="utf-8").splitlines()
lines.append(f"ram macros {sum(line.startswith('macro') for line in macros)}, "
             f"ram arrays in flops {sum(line.startswith('flops') for line in macros)}")
for match in re.finditer(r"^unit (\S+)\s+slack\s+(\S+)(.*)$", timing, re.M):
    lines.append(f"slack {match.group(1):18s} {match.group(2):>8s} {match.group(3).strip()}")
reset = re.search(r"^reset setup .*$", timing, re.M)
if reset is None:
    sys.exit("summarize: timing.log has no reset path line")
lines.append(reset.group(0))
worst = re.search(r"^wns.*$", timing, re.M)
if worst is None:
    sys.exit("summarize: timing.log has no worst negative slack")
lines.append(worst.group(0))
summary = "\n".join(lines) + "\n"
(folder / "summary.txt").write_text(summary, encoding="utf-8")
print(summary, end="")
