#!/usr/bin/env python3
"""Merge the coverage files of the test runs and report line, branch and cover point figures."""
import argparse
import collections
import os
import re
import subprocess
import sys

MINIMUM = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_FILE = re.compile(r"^dv/checkers/cgf_cov_\w+\.sv$")
COVER_NAME = re.compile(r"^(C\d+)_\w+$")
COVER_IDS = ["C%d" % n for n in range(1, 14)]


def fail(message):
    print("coverage: FAIL (%s)" % message)
    sys.exit(1)


def read_exclusions(path):
    # <file> <line>[-<last>] line|branch|all <reason>, or cover <name> <reason>
    source, cover = {}, {}
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        span = re.match(r"^(\d+)(?:-(\d+))?$", fields[1]) if len(fields) > 1 else None
        if fields[0] == "cover" and len(fields) >= 3:
            cover[fields[1]] = " ".join(fields[2:])
        elif len(fields) == 4 and span and fields[2] in ("line", "branch", "all"):
            first = int(span.group(1))
            last = int(span.group(2) or first)
            if last < first:
                fail("%s:%d has an empty line range" % (path, number))
            source[(fields[0], first, last, fields[2])] = fields[3]
        else:
            fail("%s:%d is not an exclusion: %s" % (path, number, text))
    return source, cover


def shipped_units(flists=("rtl/cgf_term.f", "rtl/cgf_regen.f")):
    units = set()
    for flist in flists:
        for text in open(flist):
            text = text.strip()
            if text.startswith("-f "):
                units |= shipped_units([text[3:].strip()])
            elif text.startswith("rtl/") and text.endswith(".v"):
                units.add(unit_of(text))
    return units


def unit_of(path):
    return path.split("/")[1]


def span_lines(keys):
    # S holds the source lines of a block's statements, such as 100-102,104
    lines = set()
    for part in keys.get("S", "").split(","):
        match = re.match(r"^(\d+)(?:-(\d+))?$", part)
        if match:
            lines.update(range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1))
        elif part:
            return None
    return lines or {int(keys["l"])}


def read_points(path, errors):
    # Yields (keys, count) of every point, or records why the file is unusable
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            if not match:
                errors.append("unparsed line %d of %s" % (number, path))
                return []
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if any(k not in keys for k in ("f", "l", "t")):
                errors.append("point without file, line or type at line %d of %s" % (number, path))
                return []
            points.append((keys, int(match.group(2))))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else None


def below(figure):
    return figure is not None and figure < MINIMUM


def shown(hit, total):
    figure = percent(hit, total)
    return "%6d/%6d %5.1f%%" % (hit, total, figure) if total else "%20s" % "no points"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--gaps", help="uncovered lines and branches of every unit")
    parser.add_argument("--figures-advisory", action="store_true",
                        help="print figures below 90%% as FAIL without failing the report")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    missing = [f for f in args.files if not os.path.isfile(f)]
    if missing:
        fail("no coverage file %s" % ", ".join(missing))
    empty = [f for f in args.files if os.path.getsize(f) == 0]
    if empty:
        fail("empty coverage file %s" % ", ".join(empty))
    if not os.path.isfile(args.exclusions):
        fail("no exclusion list %s" % args.exclusions)

    # Every run must have reached RTL of its own
    errors = []
    for path in args.files:
        points = read_points(path, errors)
        if not any(os.path.normpath(keys["f"]).startswith("rtl/") for keys, _ in points):
            errors.append("no RTL points in %s" % path)
    if errors:
        fail("; ".join(errors))

    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    if os.path.exists(args.merged):
        os.remove(args.merged)
    try:
        merge = subprocess.run([tool, "--write", args.merged] + args.files, capture_output=True, text=True)
    except OSError as error:
        fail("cannot run %s: %s" % (tool, error))
    if merge.returncode != 0 or not os.path.isfile(args.merged):
        fail("%s --write: %s" % (tool, merge.stderr.strip() or merge.returncode))

    # Instances of one module and runs of every build are summed by file, line and column
    points = collections.Counter()
    covers = collections.Counter()
    for keys, count in read_points(args.merged, errors):
        path = os.path.normpath(keys["f"])
        kind = keys["t"]
        if kind == "user" and COVER_FILE.match(path):
            covers[keys.get("o", "")] += count
        elif path.startswith("rtl/") and kind in ("line", "branch"):
            lines = span_lines(keys) if kind == "line" else {int(keys["l"])}
            if lines is None:
                fail("unparsed line span %s in %s" % (keys["S"], args.merged))
            points[(path, int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""), tuple(sorted(lines)))] += count
        elif path.startswith("rtl/"):
            fail("point of unknown type %s in %s" % (kind, args.merged))
    if errors:
        fail("; ".join(errors))

    source_excl, cover_excl = read_exclusions(args.exclusions)
    used = set()

    def excluded(path, line, kind):
        found = [key for key in source_excl
                 if key[0] == path and key[1] <= line <= key[2] and key[3] in ("all", kind)]
        used.update(found)
        return bool(found)

    # A source line is covered when a block holding one of its statements ran, a branch when
    # its arm was taken
    lines = collections.defaultdict(bool)
    branches = collections.defaultdict(bool)
    for (path, line, column, kind, what, span), count in points.items():
        if kind == "branch":
            if not excluded(path, line, "branch"):
                key = (path, line, column, what)
                branches[key] = branches[key] or count > 0
        else:
            for source_line in span:
                if not excluded(path, source_line, "line"):
                    lines[(path, source_line)] = lines[(path, source_line)] or count > 0
    stale = sorted(set(source_excl) - used)
    if stale:
        errors.append("exclusion matches no point: %s" % ", ".join("%s:%d-%d %s" % key for key in stale))

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in lines.items():
        per_unit[unit_of(path)][0] += 1
        per_unit[unit_of(path)][1] += hit
    for (path, _, _, _), hit in branches.items():
        per_unit[unit_of(path)][2] += 1
        per_unit[unit_of(path)][3] += hit

    shipped = shipped_units()
    low = []
    print("%-8s %20s %20s" % ("unit", "lines", "branches"))
    total = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        lines_total, lines_hit, branch_total, branch_hit = per_unit[unit]
        total = [a + b for a, b in zip(total, per_unit[unit])]
        note = ""
        if below(percent(lines_hit, lines_total)) or below(percent(branch_hit, branch_total)):
            note = "  FAIL below 90%"
            if unit in shipped:
                low.append(unit)
        print("%-8s %s %s%s" % (unit, shown(lines_hit, lines_total), shown(branch_hit, branch_total), note))
    note = ""
    if below(percent(total[1], total[0])) or below(percent(total[3], total[2])):
        note = "  FAIL below 90%"
        low.append("design")
    print("%-8s %s %s%s" % ("design", shown(total[1], total[0]), shown(total[3], total[2]), note))
    for unit in sorted(shipped - set(per_unit)):
        errors.append("unit %s produced no data" % unit)

    # Cover points of the test plan, summed over instances and runs
    print("\n%-28s %10s" % ("cover point", "hits"))
    seen_ids = set()
    def order(name):
        match = COVER_NAME.match(name)
        return (int(match.group(1)[1:]) if match else 99, name)

    for name in sorted(covers, key=order):
        match = COVER_NAME.match(name)
        if not match:
            errors.append("cover point %s is not named C<n>_<what>" % name)
            continue
        seen_ids.add(match.group(1))
        note = ""
        if covers[name] == 0:
            if name in cover_excl:
                note = "  not hit, known issue: %s" % cover_excl[name]
            else:
                errors.append("cover point %s not hit" % name)
                note = "  FAIL not hit"
        print("%-28s %10d%s" % (name, covers[name], note))
    for cover_id in COVER_IDS:
        if cover_id in seen_ids:
            continue
        if cover_id in cover_excl:
            print("%-28s %10s  known issue: %s" % (cover_id, "-", cover_excl[cover_id]))
        else:
            errors.append("no cover point for %s" % cover_id)
    stale_covers = sorted(n for n in cover_excl
                          if (n in COVER_IDS and n in seen_ids)
                          or (n not in COVER_IDS and (n not in covers or covers[n] > 0)))
    if stale_covers:
        errors.append("cover exclusion for a point that is hit or missing: %s" % ", ".join(stale_covers))

    if args.gaps:
        with open(args.gaps, "w") as out:
            for unit in sorted(per_unit):
                lines_total, lines_hit, branch_total, branch_hit = per_unit[unit]
                out.write("%s: lines %d of %d, branches %d of %d\n" % (
                    unit, lines_hit, lines_total, branch_hit, branch_total))
                for path, line in sorted(k for k, hit in lines.items() if not hit and unit_of(k[0]) == unit):
                    out.write("  line    %s:%d\n" % (path, line))
                for path, line, column, what in sorted(
                        k for k, hit in branches.items() if not hit and unit_of(k[0]) == unit):
                    out.write("  branch  %s:%d:%s %s\n" % (path, line, column, what))

    if low:
        message = "below 90%%: %s" % ", ".join(low)
        if args.figures_advisory:
            print("coverage: FAIL figures %s (advisory, does not fail the target)" % message)
        else:
            errors.append(message)
    if errors:
        fail("; ".join(errors))
    print("coverage: PASS")


if __name__ == "__main__":
    main()
