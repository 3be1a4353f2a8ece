#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"(-?[0-9.]+(?:e[+-]?[0-9]+)?)"

# One pattern for each line that a summary section of the final report holds
FINISH_SECTIONS = {
    "report_tns": rf"tns max {NUMBER}",
    "report_wns": rf"wns max {NUMBER}",
    "report_worst_slack": rf"worst slack max {NUMBER}",
    "report_clock_min_period": rf"clk period_min = {NUMBER} fmax = {NUMBER}",
    "max_slew_violation_count": r"max slew violation count ([0-9]+)",
    "max_fanout_violation_count": r"max fanout violation count ([0-9]+)",
    "max_cap_violation_count": r"max cap violation count ([0-9]+)",
    "setup_violation_count": r"setup violation count ([0-9]+)",
    "hold_violation_count": r"hold violation count ([0-9]+)",
}
CORNER_LINE = re.compile(
    rf"(\w+) (setup|hold) worst {NUMBER} total {NUMBER} failing ([0-9]+)"
)
ELAPSED = re.compile(r"Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec")

failures = []
figures = []


def fail(message):
    failures.append(message)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return ""
    return path.read_text()


def read_metrics(path):
    text = read_text(path)
    return json.loads(text) if text else {}


def metric(table, key):
    if key not in table:
        fail(f"missing metric {key}")
        return 0
    return table[key]


def sections(text):
    """Split a flow report into its sections, keyed by title."""
    found = {}
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.startswith("=====") and index + 2 < len(lines):
            title = lines[index + 1].strip()
            body = []
            for following in lines[index + 3 :]:
                if following.startswith("====="):
                    break
                if following.strip():
                    body.append(following.strip())
            found[title] = body
    return found


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: layout_check.py WORK_FOLDER TOP")
    work = Path(sys.argv[1])
    top = sys.argv[2]
    logs = work / "logs" / "asap7" / top / "base"
    reports = work / "reports" / "asap7" / top / "base"

    # FINAL REPORT
    finish = sections(read_text(reports / "6_finish.rpt"))
    values = {}
    for name, pattern in FINISH_SECTIONS.items():
        body = finish.get(f"finish {name}")
        if body is None:
            fail(f"missing section {name} in 6_finish.rpt")
            continue
        if name == "report_clock_min_period":
            # The virtual port clock has a line of its own with no period
            body = [line for line in body if not line.startswith("clk_ports ")]
        if len(body) != 1 or not re.fullmatch(pattern, body[0]):
            fail(f"unparsed line in section {name} of 6_finish.rpt: {body}")
            continue
        values[name] = [float(group) for group in re.fullmatch(pattern, body[0]).groups()]
    violators = finish.get("finish report_check_types -max_slew -max_cap -max_fanout -violators")
    if violators is None:
        fail("missing section of slew, load and fan-out violators in 6_finish.rpt")
    elif violators:
        fail(f"slew, load or fan-out violators: {violators[:3]}")
    for name in ("max_slew", "max_fanout", "max_cap", "setup", "hold"):
        count = values.get(f"{name}_violation_count", [0])[0]
        if count:
            fail(f"{name} violations: {count:.0f}")

    # SLACK BY CORNER
    seen = {}
    for line in read_text(reports / "6_corners.rpt").splitlines():
        match = CORNER_LINE.fullmatch(line.strip())
        if not match:
            fail(f"unparsed line in 6_corners.rpt: {line}")
            continue
        corner, check, worst, total, failing = match.groups()
        seen[corner, check] = (float(worst), float(total), int(failing))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in seen:
                fail(f"no {check} slack at corner {corner}")
                continue
            worst, total, failing = seen[corner, check]
            figures.append((f"{check} WNS / TNS at {corner} (ps)", f"{worst:.1f} / {total:.1f}"))
            if worst < 0 or failing:
                fail(f"negative {check} slack at corner {corner}: {worst} ps, {failing} endpoints")
    if set(seen) - {(corner, check) for corner in CORNERS for check in CHECKS}:
        fail(f"unexpected corners in 6_corners.rpt: {sorted(seen)}")

    # ROUTING
    route = read_metrics(logs / "5_2_route.json")
    final = read_metrics(logs / "6_report.json")
    drc_errors = metric(route, "detailedroute__route__drc_errors")
    drc_lines = [line for line in read_text(reports / "5_route_drc.rpt").splitlines() if line.strip()]
    drc_listed = sum(line.startswith("violation type") for line in drc_lines)
    if drc_lines and not drc_listed:
        fail(f"unparsed line in 5_route_drc.rpt: {drc_lines[0]}")
    if drc_errors or drc_listed:
        fail(f"router DRC violations: {drc_errors} counted, {drc_listed} listed")
    nets = metric(final, "finish__design__nets")
    routed = metric(route, "detailedroute__route__net") + metric(route, "detailedroute__route__net__special")
    if routed < nets or nets == 0:
        fail(f"nets not routed: {nets - routed} of {nets}")

    # RUN TIME
    seconds = 0.0
    stage_logs = sorted(logs.glob("[1-6]_*.log"))
    if not stage_logs:
        fail(f"no stage logs in {logs}")
    for log in stage_logs:
        times = ELAPSED.findall(log.read_text())
        if not times and not log.name.endswith(".tmp.log"):
            fail(f"no elapsed time in {log.name}")
        for hours, minutes, secs in times:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)

    figures[:0] = [
        ("standard cells, placed / at floorplan",
         f"{metric(final, 'finish__design__instance__count__stdcell')} / "
         f"{metric(read_metrics(logs / '2_1_floorplan.json'), 'floorplan__design__instance__count__stdcell')}"),
        ("macros", metric(final, "finish__design__instance__count__macros")),
        ("cell area, standard cells / macros (um2)",
         f"{metric(final, 'finish__design__instance__area__stdcell'):.0f} / "
         f"{metric(final, 'finish__design__instance__area__macros'):.0f}"),
        ("core area (um2)", f"{metric(final, 'finish__design__core__area'):.0f}"),
        ("utilization", f"{metric(final, 'finish__design__instance__utilization'):.3f}"),
        ("fmax at the slow corner (MHz)", f"{values.get('report_clock_min_period', [0, 0])[1]:.1f}"),
    ]
    figures.extend([
        ("router DRC violations", drc_errors),
        ("nets routed", f"{routed} of {nets}"),
        ("flow run time (s)", f"{seconds:.0f}"),
    ])

    for name, value in figures:
        print(f"      {name}: {value}")
    for message in failures:
        print(f"FAIL  {top} layout: {message}")
    if failures:
        sys.exit(1)
    print(f"ok    {top} layout routed and timed at both corners")


if __name__ == "__main__":
    main()
