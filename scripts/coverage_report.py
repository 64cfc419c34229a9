#!/usr/bin/env python3
"""Merge the coverage files of the CI runs and report line, branch and cover point figures."""
import argparse
import collections
import os
import re
import subprocess
import sys

MINIMUM = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_KINDS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}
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


def shipped_units():
    units = set()
    for flist in ("rtl/cgf_term.f", "rtl/cgf_regen.f"):
        for text in open(flist):
            text = text.strip()
            if text.startswith("rtl/") and text.endswith(".v"):
                units.add(unit_of(text))
    return units


def unit_of(path):
    return path.split("/")[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--missed", help="list of the points not hit")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    missing = [f for f in args.files if not os.path.isfile(f)]
    if missing:
        fail("no coverage file %s" % ", ".join(missing))
    if not os.path.isfile(args.exclusions):
        fail("no exclusion list %s" % args.exclusions)
    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    try:
        merge = subprocess.run([tool, "--write", args.merged] + args.files, capture_output=True, text=True)
    except OSError as error:
        fail("cannot run %s: %s" % (tool, error))
    if merge.returncode != 0 or not os.path.isfile(args.merged):
        fail("%s --write: %s" % (tool, merge.stderr.strip() or merge.returncode))

    # Instances of one module share their points
    points = collections.Counter()
    covers = collections.Counter()
    for number, text in enumerate(open(args.merged), 1):
        text = text.rstrip("\n")
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(text)
        if not match:
            fail("unparsed line %d of %s" % (number, args.merged))
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        count = int(match.group(2))
        if any(k not in keys for k in ("f", "l", "t")):
            fail("point without file, line or type at line %d of %s" % (number, args.merged))
        path = os.path.normpath(keys["f"])
        if keys["t"] == "user" and COVER_FILE.match(path):
            covers[keys.get("o", "")] += count
        elif path.startswith("rtl/") and keys["t"] in ("line", "branch"):
            kind = "branch" if keys.get("o") in BRANCH_KINDS else "line"
            points[(path, int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""))] += count
        elif path.startswith("rtl/"):
            fail("point of unknown type %s at line %d of %s" % (keys["t"], number, args.merged))

    source_excl, cover_excl = read_exclusions(args.exclusions)
    used = set()
    lines = collections.defaultdict(lambda: [False, False])
    branches = collections.defaultdict(list)
    missed = []
    for (path, line, column, kind, what), count in sorted(points.items()):
        excluded = [key for key in source_excl
                    if key[0] == path and key[1] <= line <= key[2] and key[3] in ("all", kind)]
        if excluded:
            used.update(excluded)
            continue
        hit = count > 0
        state = lines[(path, line)]
        state[0] = True
        state[1] = state[1] or hit
        if kind == "branch":
            branches[(path, line, column, what)].append(hit)
        if not hit:
            missed.append("%s:%d:%s %s" % (path, line, column, what))
    errors = []
    stale = sorted(set(source_excl) - used)
    if stale:
        errors.append("exclusion matches no point: %s" % ", ".join("%s:%d-%d %s" % key for key in stale))

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), (_, hit) in lines.items():
        figures = per_unit[unit_of(path)]
        figures[0] += 1
        figures[1] += hit
    for (path, _, _, _), hits in branches.items():
        figures = per_unit[unit_of(path)]
        figures[2] += 1
        figures[3] += any(hits)

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print("%-8s %17s %17s" % ("unit", "lines", "branches"))
    total = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        lines_total, lines_hit, branch_total, branch_hit = per_unit[unit]
        total = [a + b for a, b in zip(total, per_unit[unit])]
        low = percent(lines_hit, lines_total) < MINIMUM or percent(branch_hit, branch_total) < MINIMUM
        print("%-8s %5d/%5d %5.1f%% %5d/%5d %5.1f%%%s" % (
            unit, lines_hit, lines_total, percent(lines_hit, lines_total), branch_hit, branch_total,
            percent(branch_hit, branch_total), "  below 90%" if low else ""))
    line_whole = percent(total[1], total[0])
    branch_whole = percent(total[3], total[2])
    print("%-8s %5d/%5d %5.1f%% %5d/%5d %5.1f%%" % (
        "design", total[1], total[0], line_whole, total[3], total[2], branch_whole))
    for unit in sorted(shipped_units() - set(per_unit)):
        errors.append("unit %s produced no data" % unit)
    if line_whole < MINIMUM:
        errors.append("lines %.1f%% below %.0f%%" % (line_whole, MINIMUM))
    if branch_whole < MINIMUM:
        errors.append("branches %.1f%% below %.0f%%" % (branch_whole, MINIMUM))

    # Cover points of the test plan, summed over instances and runs
    print("\n%-28s %10s" % ("cover point", "hits"))
    seen_ids = set()
    for name in sorted(covers, key=lambda n: (int(COVER_NAME.match(n).group(1)[1:]) if COVER_NAME.match(n) else 99, n)):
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
                note = "  not hit"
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

    if args.missed:
        with open(args.missed, "w") as out:
            out.write("\n".join(missed) + "\n")
    if errors:
        fail("; ".join(errors))
    print("coverage: PASS")


if __name__ == "__main__":
    main()
