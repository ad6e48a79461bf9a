#!/usr/bin/env python3
"""Summarizes the synthesis run: cells, area, macros and worst setup paths at the slow corner."""
import pathlib
import re
import sys

synth_dir = pathlib.Path(sys.argv[1])
stat_file = synth_dir / "reports/asap7/apd_top/base/synth_stat.txt"
timing_file = synth_dir / "timing.rpt"


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


if not stat_file.exists():
    fail(f"missing {stat_file}")
if not timing_file.exists():
    fail(f"missing {timing_file}")

stat = stat_file.read_text()
cells = re.findall(r"^\s*(\d+)\s+\S+\s+apd_top\s*$", stat, re.M)
area = re.findall(r"Chip area for (?:top )?module '?\\?apd_top'?:\s+([\d.]+)", stat)
netlist = synth_dir / "results/asap7/apd_top/base/1_2_yosys.v"
if not netlist.exists():
    fail(f"missing {netlist}")
macros = len(re.findall(r"^\s*fake(?:regfile|ram7)_\w+\s+\S+\s*\(", netlist.read_text(), re.M))
if not cells or not area:
    fail("cell count or area not found in the synthesis statistics")

timing = timing_file.read_text()
for section in ("SECTION setup_summary", "SECTION setup_paths", "SECTION end"):
    if section not in timing:
        fail(f"timing report lacks '{section}'")
worst = re.search(r"worst slack(?: max)?\s+(-?[\d.]+)", timing)
tns = re.search(r"tns(?: max)?\s+(-?[\d.]+)", timing)
if not worst or not tns:
    fail("worst slack or TNS not found in the timing report")

print(f"cells            {cells[-1]}")
print(f"area (um^2)      {area[-1]}")
print(f"macro instances  {macros}")
print(f"worst setup (ps) {worst.group(1)}")
print(f"tns (ps)         {tns.group(1)}")
endpoints = re.findall(r"^Endpoint\s*:?\s*(\S+)|^\s*(-?[\d.]+)\s+slack \((?:VIOLATED|MET)\)", timing, re.M)
for line in re.findall(r"^Startpoint: .*$|^Endpoint: .*$|^.*slack \((?:VIOLATED|MET)\).*$", timing, re.M)[:30]:
    print(line.strip())
