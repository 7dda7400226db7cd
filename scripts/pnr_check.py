#!/usr/bin/env python3
import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
RESET_FANOUT_LIMIT = 64
UNCONSTRAINED = 1e29
FINAL_STAGE = "6_final"
STAGE_GROUPS = ("synthesis", "floorplan", "placement", "clock_tree", "global_routing",
                "detailed_routing", "rest")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as err:
        raise ReportError(f"{path}: {err}") from err
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        try:
            values[key] = float(metrics[key])
        except (TypeError, ValueError) as err:
            raise ReportError(f"{path}: {key} = {metrics[key]!r} is not a number") from err
    return values


def sections(path):
    """Lines of each '== title' section, blank lines dropped."""
    found = {}
    title = None
    for line in read_text(path).splitlines():
        if line.startswith("== "):
            title = line[3:].strip()
            if title in found:
                raise ReportError(f"{path}: section {title!r} twice")
            found[title] = []
        elif line.strip():
            if title is None:
                raise ReportError(f"{path}: line outside a section: {line!r}")
            found[title].append(line.strip())
    return found


def parse(lines, title, patterns):
    """Every line of a section must match one pattern; returns the matches by pattern name."""
    matches = {}
    for line in lines:
        for name, pattern in patterns.items():
            match = re.fullmatch(pattern, line)
            if match:
                matches.setdefault(name, []).append(match)
                break
        else:
            raise ReportError(f"section {title!r}: cannot parse {line!r}")
    return matches


def section(found, title):
    if title not in found:
        raise ReportError(f"no section {title!r}")
    return found[title]


def count_left(found, title, count, error, listed=None):
    """Both figures of the one count line of a section, whose other lines must match listed."""
    matches = parse(section(found, title), title, {"count": count, **(listed or {})})
    if len(matches.get("count", [])) != 1:
        raise ReportError(error)
    return matches["count"][0][1], int(matches["count"][0][2])


def negative(value):
    """True for a negative figure, including one printed as -0.0."""
    return math.copysign(1.0, value) < 0


def check_slack(found, failures):
    title = "slack per corner (ps)"
    matches = parse(section(found, title), title, {
        "slack": rf"(\w+) (setup|hold) worst {NUMBER} tns {NUMBER} negative endpoints (\d+)",
        "path": rf"(\w+) (setup|hold) (path|output|input) {NUMBER} (\S+) to (\S+)",
        "none": r"(\w+) (setup|hold) (path|output|input) none",
    })
    slack = {}
    for match in matches.get("slack", []):
        key = (match[1], match[2])
        if key in slack:
            raise ReportError(f"{match[2]} slack at {match[1]} twice")
        slack[key] = (float(match[3]), float(match[4]), int(match[5]))
    paths = {}
    for match in matches.get("path", []) + matches.get("none", []):
        key = (match[1], match[2], match[3])
        if key in paths:
            raise ReportError(f"{match[2]} {match[3]} path at {match[1]} twice")
        paths[key] = match if match.lastindex > 3 else None
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"no {check} slack at {corner}")
            worst, tns, count = slack[(corner, check)]
            # OpenSTA gives an infinite worst slack when nothing is constrained
            if abs(worst) >= UNCONSTRAINED:
                raise ReportError(f"no constrained {check} path at {corner}")
            kinds = ("path", "output", "input") if check == "hold" else ("path", "output")
            for kind in kinds:
                if (corner, check, kind) not in paths:
                    raise ReportError(f"no {check} {kind} line at {corner}")
                match = paths[(corner, check, kind)]
                if match is None:
                    raise ReportError(f"no constrained {check} {kind} path at {corner}")
                path_slack = float(match[4])
                if kind == "path" and abs(path_slack - worst) > 0.05:
                    raise ReportError(f"{check} path at {corner} has slack {path_slack}, "
                                      f"not the worst slack {worst}")
                if path_slack < worst - 0.05:
                    raise ReportError(f"{check} {kind} path at {corner} below the worst slack")
            if negative(worst) != (count > 0) or (count > 0) != negative(tns):
                raise ReportError(f"{check} at {corner}: {count} negative endpoints against "
                                  f"worst {worst} and tns {tns}")

        setup, setup_tns, setup_count = slack[(corner, "setup")]
        hold, hold_tns, hold_count = slack[(corner, "hold")]
        print(f"{corner}: WNS {min(setup, 0.0):.1f} ps (worst setup slack {setup:.1f}), "
              f"TNS {setup_tns:.1f} ps, {setup_count} setup endpoints negative, "
              f"worst hold slack {hold:.1f} ps (hold TNS {hold_tns:.1f}), "
              f"{hold_count} hold endpoints negative")
        for check, kind, label in (("setup", "path", "worst setup path"),
                                   ("setup", "output", "worst output setup"),
                                   ("hold", "path", "worst hold path"),
                                   ("hold", "output", "worst output hold"),
                                   ("hold", "input", "worst input hold")):
            match = paths[(corner, check, kind)]
            print(f"  {label} {float(match[4]):.1f} ps, {match[5]} to {match[6]}")
        if negative(setup) or negative(setup_tns):
            failures.append(f"negative setup slack at {corner}")
        if negative(hold) or negative(hold_tns):
            failures.append(f"negative hold slack at {corner}")


def report_stages(found):
    """Time and peak memory of the flow stages, for the record and not a criterion."""
    title = "flow stages (time h:mm:ss, peak memory MB)"
    names = r"(?: missing ([\w ]+?))?(?: no figures ([\w ]+))?"
    matches = parse(section(found, title), title, {
        "total": r"total\s+(\d+):(\d\d):(\d\d)\s+(\d+) logs (\d+)( partial)?",
        "group": rf"(\w+)\s+(?:(\d+:\d\d:\d\d)\s+(\d+) logs (\d+)|none){names}",
    })
    groups = {}
    for match in matches.get("group", []):
        if match[1] in groups:
            raise ReportError(f"flow stage {match[1]} twice")
        groups[match[1]] = match
    if set(groups) != set(STAGE_GROUPS) or len(matches.get("total", [])) != 1:
        raise ReportError("flow stages incomplete")
    for group in STAGE_GROUPS:
        match = groups[group]
        figures = f"{match[2]}, {int(match[3]) / 1024:.1f} GB" if match[2] else "none"
        notes = ([f"no log {name}" for name in (match[5] or "").split()]
                 + [f"{name} without figures" for name in (match[6] or "").split()])
        if notes:
            figures += f" ({', '.join(notes)})"
        print(f"  {group.replace('_', ' ')}: {figures}")
    total = matches["total"][0]
    print(f"  total {total[1]}:{total[2]}:{total[3]}, peak {int(total[4]) / 1024:.1f} GB"
          + (", partial" if total[6] else ""))


def main():
    parser = argparse.ArgumentParser(
        description="Pass criteria of the layout, from the flow's reports and logs.")
    parser.add_argument("reports", type=Path, help="reports folder of the flow")
    parser.add_argument("logs", type=Path, help="logs folder of the flow")
    parser.add_argument("--stage", default=FINAL_STAGE,
                        help="database the layout report was made from (default 6_final)")
    args = parser.parse_args()
    reports, logs, stage = args.reports, args.logs, args.stage
    final = stage == FINAL_STAGE
    failures = []

    try:
        if final:
            layout_report = reports / "uln_pnr.rpt"

            # size
            size = read_metrics(logs / "6_report.json", (
                "finish__design__instance__count__stdcell",
                "finish__design__instance__count__macros",
                "finish__design__instance__area__stdcell",
                "finish__design__instance__utilization",
            ))
            cells = int(size["finish__design__instance__count__stdcell"])
            macros = int(size["finish__design__instance__count__macros"])
            area = size["finish__design__instance__area__stdcell"]
            utilization = 100.0 * size["finish__design__instance__utilization"]
            print(f"standard cells {cells} (area {area:.1f} um2), macros {macros}, "
                  f"utilization {utilization:.1f} percent")

            # router violations, from the router's metric and its own report
            drc = read_metrics(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
            drc_errors = int(drc["detailedroute__route__drc_errors"])
            drc_listed = len(re.findall(r"^\s*violation type:",
                                        read_text(reports / "5_route_drc.rpt"), re.MULTILINE))
            print(f"router DRC violations {drc_errors}, listed in 5_route_drc.rpt {drc_listed}")
            if drc_errors != 0 or drc_listed != 0:
                failures.append("router DRC violations")

            # Each file is written after the one before it, so an older one is left from an
            # earlier run.
            order = [reports / "5_route_drc.rpt", logs / "5_2_route.json",
                     logs / "6_report.json", layout_report]
        else:
            layout_report = reports / f"uln_pnr_{stage}.rpt"
            stage_logs = sorted(logs.glob(f"{stage.split('_')[0]}_*.log"))
            stage_logs = [path for path in stage_logs if not path.name.endswith(".tmp.log")]
            if not stage_logs:
                raise ReportError(f"no log of stage {stage} in {logs}")
            order = stage_logs[-1:] + [layout_report]
            print(f"stage {stage}: size, router DRC and routing are checked only at "
                  f"{FINAL_STAGE}, and slack comes from placement estimates of the wires")

        found = sections(layout_report)
        for earlier, later in zip(order, order[1:]):
            if later.stat().st_mtime < earlier.stat().st_mtime:
                raise ReportError(f"{later} is older than {earlier.name}, left from an earlier run")

        # slack per corner
        check_slack(found, failures)

        # placement
        instances, unplaced = count_left(found, "placement", r"instances (\d+) unplaced (\d+)",
                                         "no instance count")
        print(f"instances {instances}, unplaced {unplaced}")
        if unplaced:
            failures.append("unplaced instances")

        # routing
        nets, unrouted = count_left(found, "routing", r"signal nets (\d+) unrouted (\d+)",
                                    "no net count", {"net": r"unrouted net \S+"})
        print(f"signal nets {nets}, unrouted {unrouted}"
              + ("" if final else f" (not a criterion at {stage})"))
        if unrouted and final:
            failures.append("unrouted nets")

        # reset tree
        title = "reset tree"
        matches = parse(section(found, title), title, {
            "port": r"port sinks (\d+) not buffers (\d+)",
            "tree": r"tree nets (\d+) buffers (\d+) largest fanout (\d+) limit (\d+)",
        })
        if len(matches.get("port", [])) != 1 or len(matches.get("tree", [])) != 1:
            raise ReportError("reset tree incomplete")
        port, tree = matches["port"][0], matches["tree"][0]
        print(f"rst_n: {tree[2]} buffers, {tree[1]} nets, largest fanout {tree[3]}")
        if int(tree[4]) != RESET_FANOUT_LIMIT:
            raise ReportError(f"reset fanout limit {tree[4]}, expected {RESET_FANOUT_LIMIT}")
        if int(port[1]) == 0 or int(port[2]) != 0 or int(tree[2]) == 0:
            failures.append("rst_n port not buffered")
        if int(tree[3]) > RESET_FANOUT_LIMIT:
            failures.append(f"rst_n tree net with fanout above {RESET_FANOUT_LIMIT}")

        # hold buffers, reported for comparison between layouts and not a criterion
        title = "hold buffers per unit"
        matches = parse(section(found, title), title, {
            "total": r"total\s+(\d+)",
            "unit": r"(\S+)\s+(\d+)",
        })
        if len(matches.get("total", [])) != 1:
            raise ReportError("no hold buffer total")
        total = int(matches["total"][0][1])
        units = [(match[1], int(match[2])) for match in matches.get("unit", [])]
        if sum(count for _, count in units) != total:
            raise ReportError(f"hold buffers per unit do not add up to the total {total}")
        print(f"hold buffers {total}: " + ", ".join(f"{unit} {count}" for unit, count in units))

        # flow stages
        print("flow stages:")
        report_stages(found)
    except ReportError as err:
        print(f"FAIL: {err}")
        return 1

    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        return 1
    print("PASS" if final else f"PASS at {stage}, on the criteria checked there")
    return 0


if __name__ == "__main__":
    sys.exit(main())
