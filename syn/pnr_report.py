#!/usr/bin/env python3
"""Prints the layout figures of one unit and fails on a missing report, an unparsed line or a missed target."""
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CORNER_KEYS = ("setup_ws", "setup_tns", "hold_ws", "hold_tns")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read(path):
    if not path.exists():
        fail(f"missing {path}")
    return path.read_text()


if len(sys.argv) != 3:
    fail("usage: pnr_report.py PNR_DIR UNIT")
work = pathlib.Path(sys.argv[1])
unit = sys.argv[2]
design = {
    "top": "apd_top",
    "frontend": "apd_frontend",
    "codegen": "apd_codegen",
    "dll": "apd_dll",
    "carrier": "apd_carrier",
    "symsync": "apd_symsync",
    "suphost": "apd_suphost",
    "acq": "apd_acq",
}.get(unit)
if design is None:
    fail(f"unknown unit '{unit}'")
log_dir = work / "logs/asap7" / design / "base"
report_dir = work / "reports/asap7" / design / "base"

# STA REPORT
# Every line between the section markers must be one the parser knows.
sta = read(log_dir / "7_apd_sta.log")
if "SECTION end" not in sta:
    fail("timing report has no end marker, so the timing step did not finish")
if "SECTION error" in sta:
    fail(re.search(r"SECTION error.*", sta).group(0))
known = [
    r"SECTION .*",
    r"logic_cells \d+",
    r"macros \d+",
    r"Design area [\d.]+ um\^2 [\d.]+% utilization\.",
    r"(setup|hold)_(ws|tns) -?[\d.]+",
    r"Clock clk",
    r"-?[\d.]+ source latency .*",
    r"-?[\d.]+ target latency .*",
    r"-?[\d.]+ clock uncertainty",
    r"-?[\d.]+ CRPR",
    r"-+",
    r"-?[\d.]+ setup skew",
]
body = sta[sta.index("SECTION area"):sta.index("SECTION paths")]
for line in body.splitlines():
    text = line.strip()
    if text and not any(re.fullmatch(pattern, text) for pattern in known):
        fail(f"unparsed line in the timing report: '{text}'")

figures = {}
cells = re.search(r"^logic_cells (\d+)$", body, re.M)
macros = re.search(r"^macros (\d+)$", body, re.M)
area = re.search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", body, re.M)
if not cells or not macros or not area:
    fail("cell count, macro count or design area missing from the timing report")
figures["cells"] = int(cells.group(1))
figures["macros"] = int(macros.group(1))
figures["area_um2"] = float(area.group(1))
figures["utilization_pct"] = float(area.group(2))

for corner in CORNERS:
    section = re.search(rf"^SECTION corner {corner}$(.*?)(?=^SECTION )", body + "SECTION ", re.M | re.S)
    if not section:
        fail(f"corner {corner} missing from the timing report")
    text = section.group(1)
    for key in CORNER_KEYS:
        value = re.search(rf"^{key} (-?[\d.]+)$", text, re.M)
        if not value:
            fail(f"{key} missing at corner {corner}")
        figures[f"{key}_{corner}"] = float(value.group(1))
    # The tree skew is the latency difference of the worst pair less CRPR, without the
    # uncertainty that report_clock_skew adds into its total.
    terms = [re.search(rf"^\s*(-?[\d.]+) {name}", text, re.M)
             for name in ("source latency", "target latency", "CRPR", "setup skew")]
    if not all(terms):
        fail(f"clock skew missing at corner {corner}")
    figures[f"skew_{corner}"] = sum(float(term.group(1)) for term in terms[:3])

# ROUTING
route_log = read(log_dir / "5_2_route.log")
violations = re.findall(r"Number of violations = (\d+)", route_log)
if not violations:
    fail("no violation count in the detailed routing log")
figures["drc"] = int(violations[-1])
drc_report = read(report_dir / "5_route_drc.rpt")
marked = len(re.findall(r"^\s*violation type", drc_report, re.M))
if marked != figures["drc"]:
    fail(f"routing log gives {figures['drc']} violations and the DRC report {marked}")

grt_log = read(log_dir / "5_1_grt.log")
overflow = re.findall(r"^\s*Total\s+\d+\s+\d+\s+[\d.]+%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)", grt_log, re.M)
if not overflow:
    fail("no resource usage table in the global routing log")
figures["grt_overflow"] = int(overflow[-1][2])

# RUN TIME AND MEMORY
seconds = 0.0
peak_kb = 0
steps = 0
for log in sorted(log_dir.glob("[1-6]_*.log")):
    for line in read(log).splitlines():
        if "Elapsed time:" not in line:
            continue
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
        if not match:
            fail(f"unparsed line in {log.name}: '{line.strip()}'")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
        steps += 1
if steps == 0:
    fail("no step times found in the flow logs")
figures["run_min"] = seconds / 60
figures["peak_gb"] = peak_kb / 1024 / 1024

# FIGURES
print(f"unit                 {unit} ({design})")
print(f"cells                {figures['cells']}")
print(f"macros               {figures['macros']}")
print(f"area (um^2)          {figures['area_um2']:.1f}")
print(f"utilization (%)      {figures['utilization_pct']:.1f}")
for corner in CORNERS:
    print(f"setup WNS {corner} (ps)    {figures[f'setup_ws_{corner}']:.1f}")
    print(f"setup TNS {corner} (ps)    {figures[f'setup_tns_{corner}']:.1f}")
    print(f"hold WNS {corner} (ps)     {figures[f'hold_ws_{corner}']:.1f}")
    print(f"hold TNS {corner} (ps)     {figures[f'hold_tns_{corner}']:.1f}")
    print(f"clock skew {corner} (ps)   {figures[f'skew_{corner}']:.1f}")
print(f"router DRC           {figures['drc']}")
print(f"grt overflow         {figures['grt_overflow']}")
print(f"run time (min)       {figures['run_min']:.1f} over {steps} steps")
print(f"peak memory (GB)     {figures['peak_gb']:.1f}")

# TARGETS
misses = []
for corner in CORNERS:
    for check in ("setup", "hold"):
        if figures[f"{check}_ws_{corner}"] < 0:
            misses.append(f"{check} slack at {corner} is {figures[f'{check}_ws_{corner}']:.1f} ps")
if figures["drc"] != 0:
    misses.append(f"{figures['drc']} router DRC violations")
if figures["grt_overflow"] != 0:
    misses.append(f"{figures['grt_overflow']} global routing overflows")
for miss in misses:
    print(f"MISS {miss}")
if misses:
    sys.exit(1)
print("all targets met")
