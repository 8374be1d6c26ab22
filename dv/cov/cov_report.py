import argparse
import os
import re
import sys

# Point kinds that Verilator 5.052 places on a decision arm (if, else if,
# else, case item, either side of ?:). Every other RTL point is a block.
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
LINE_PAGES = ("v_line/", "v_branch/")
COVER_RE = re.compile(r"\bcover\s+property\b")


class ReportError(Exception):
    pass


# COVERAGE DATA
def parse_dat(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise ReportError("%s: no coverage header" % path)
    for number, text in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ReportError("%s:%d: unparsed line" % (path, number))
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            key, _, value = item.partition("\002")
            fields[key] = value
        for key in ("f", "l", "page", "o"):
            if key not in fields:
                raise ReportError("%s:%d: point without %s" % (path, number, key))
        fields["count"] = int(match.group(2))
        fields["key"] = match.group(1)
        points.append(fields)
    return points


def write_dat(path, points):
    with open(path, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for point in points:
            handle.write("C '%s' %d\n" % (point["key"], point["count"]))


def read_file_list(path):
    files = []
    for text in open(path).read().splitlines():
        text = text.split("//")[0].strip()
        if text.endswith(".v") or text.endswith(".sv"):
            files.append(os.path.normpath(text))
    if not files:
        raise ReportError("%s: no source files" % path)
    return files


# EXCLUSIONS
def read_exclusions(path, sources):
    exclusions = []
    for number, text in enumerate(open(path).read().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        columns = text.split("\t")
        if len(columns) != 5:
            raise ReportError("%s:%d: want file, line, kind, text and reason" % (path, number))
        name, line, kind, source_text, reason = (column.strip() for column in columns)
        name = os.path.normpath(name)
        if name not in sources:
            raise ReportError("%s:%d: %s is not in the design" % (path, number, name))
        if kind not in BRANCH_KINDS | {"block"}:
            raise ReportError("%s:%d: unknown point kind %s" % (path, number, kind))
        if len(reason.split()) < 4:
            raise ReportError("%s:%d: no written reason" % (path, number))
        exclusions.append({"file": name, "line": int(line), "kind": kind, "text": source_text,
                           "reason": reason, "row": number, "used": 0})
    return exclusions


def locate(exclusion, path):
    # A row follows its text to the nearest line that holds exactly that
    # text, because unrelated edits above it move the line.
    lines = [text.strip() for text in open(path).read().splitlines()]
    wanted = exclusion["text"]
    found = [index + 1 for index, text in enumerate(lines) if text == wanted]
    if not found:
        raise ReportError("exclusion row %d: %s no longer holds '%s'"
                          % (exclusion["row"], exclusion["file"], wanted))
    return min(found, key=lambda line: (abs(line - exclusion["line"]), line))


# FILTER
# An RTL point is kept once per source position, whichever testbench,
# instance or parameter set it came from, so the instance path is dropped
# and the parameter suffix Verilator adds to a module name is cut.
def source_key(key):
    fields = []
    for item in key.split("\001")[1:]:
        name, _, value = item.partition("\002")
        if name == "h":
            continue
        if name == "page":
            value = re.sub(r"__[A-Za-z0-9]+$", "", value)
        fields.append(name + "\002" + value)
    return "".join("\001" + field for field in fields)


def filter_points(args):
    sources = read_file_list(args.files)
    exclusions = read_exclusions(args.exclusions, sources)
    for exclusion in exclusions:
        exclusion["at"] = locate(exclusion, exclusion["file"])

    kept, excluded, covers = [], [], []
    for dat in args.dat:
        for point in parse_dat(dat):
            name = os.path.normpath(point["f"])
            if point["page"].startswith("v_user/"):
                covers.append(point)
                continue
            if not point["page"].startswith(LINE_PAGES):
                continue
            if name not in sources:
                raise ReportError("%s: point in %s, which is not in %s" % (dat, name, args.files))
            point["key"] = source_key(point["key"])
            hit = [exclusion for exclusion in exclusions
                   if exclusion["file"] == name and exclusion["at"] == int(point["l"])
                   and exclusion["kind"] == point["o"]]
            for exclusion in hit:
                exclusion["used"] += 1
            (excluded if hit else kept).append(point)

    unused = [exclusion for exclusion in exclusions if not exclusion["used"]]
    for exclusion in unused:
        print("exclusion row %d (%s:%d %s) matches no coverage point"
              % (exclusion["row"], exclusion["file"], exclusion["at"], exclusion["kind"]))
    if unused:
        raise ReportError("stale exclusions")
    write_dat(args.out_rtl, kept)
    write_dat(args.out_excluded, excluded)
    write_dat(args.out_cover, covers)
    print("kept %d RTL points, excluded %d by %d rows, %d cover points"
          % (len(kept), len(excluded), len(exclusions), len(covers)))


# REPORT
def parse_info(path):
    lines = {}
    current = None
    for number, text in enumerate(open(path).read().splitlines(), start=1):
        if text.startswith("SF:"):
            current = os.path.normpath(text[3:])
            lines.setdefault(current, {})
        elif text.startswith("DA:"):
            if current is None:
                raise ReportError("%s:%d: DA outside a file record" % (path, number))
            line, count = text[3:].split(",")[:2]
            lines[current][int(line)] = max(lines[current].get(int(line), 0), int(count))
        elif text == "end_of_record":
            current = None
        elif not re.match(r"(TN|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):", text):
            raise ReportError("%s:%d: unparsed line" % (path, number))
    return lines


def cover_sources(folder):
    found = set()
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.normpath(os.path.join(folder, name))
        for number, text in enumerate(open(path).read().splitlines(), start=1):
            if COVER_RE.search(text.split("//")[0]):
                found.add((path, number))
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def verdict(name, value, target, known):
    met = value >= target
    if met and name in known:
        return "MET (listed as known unmet in dv/cov/cov.mk)", False
    if met:
        return "MET", True
    if name in known:
        return "NOT MET (known, listed in dv/cov/cov.mk)", True
    return "NOT MET", False


def report(args):
    sources = read_file_list(args.files)
    info = parse_info(args.info)
    points = parse_dat(args.rtl_dat)
    excluded = parse_dat(args.excluded_dat)
    covers = parse_dat(args.cover_dat)

    per_file = {name: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0,
                       "excluded": 0} for name in sources}
    for name, counts in info.items():
        if name not in per_file:
            raise ReportError("%s: line data for %s, which is not in the design" % (args.info, name))
        per_file[name]["lines"] = len(counts)
        per_file[name]["lines_hit"] = sum(1 for count in counts.values() if count)
    uncovered = []
    for point in points:
        name = os.path.normpath(point["f"])
        if point["o"] in BRANCH_KINDS:
            per_file[name]["branches"] += 1
            per_file[name]["branches_hit"] += point["count"] > 0
        if not point["count"]:
            uncovered.append((name, int(point["l"]), point["o"]))
    for point in excluded:
        per_file[os.path.normpath(point["f"])]["excluded"] += 1
    # A file of continuous assignments and instances alone has no points.
    if not any(row["lines"] for row in per_file.values()):
        raise ReportError("%s: no line data" % args.info)

    # Cover points: a property bound more than once, or run by a unit
    # testbench too, is hit when any of its instances is. Every cover
    # property in the checkers must appear in the data.
    cover_rows = {}
    for point in covers:
        where = (os.path.normpath(point["f"]), int(point["l"]), point["o"])
        row = cover_rows.setdefault(where, {"count": 0, "instances": set()})
        row["count"] += point["count"]
        row["instances"].add(point.get("h", "").rsplit(".", 1)[0])
    seen = {(name, line) for name, line, _ in cover_rows}
    absent = sorted(cover_sources(args.sva) - seen)
    if absent:
        raise ReportError("cover properties without data: "
                          + " ".join("%s:%d" % where for where in absent))

    out = []
    out.append("%-32s %15s %8s %15s %8s %5s" % ("file", "lines", "%", "branches", "%", "excl"))
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0, "excluded": 0}
    for name in sources:
        row = per_file[name]
        if not row["lines"] and not row["branches"]:
            out.append("%-32s %15s" % (name, "no points"))
            continue
        for key in total:
            total[key] += row[key]
        out.append("%-32s %7d/%-7d %7.1f%% %7d/%-7d %7.1f%% %5d" % (
            name, row["lines_hit"], row["lines"], percent(row["lines_hit"], row["lines"]),
            row["branches_hit"], row["branches"], percent(row["branches_hit"], row["branches"]),
            row["excluded"]))
    if not total["lines"] or not total["branches"] or not cover_rows:
        raise ReportError("no lines, branches or cover points to measure")
    line_figure = percent(total["lines_hit"], total["lines"])
    branch_figure = percent(total["branches_hit"], total["branches"])
    out.append("%-32s %7d/%-7d %7.1f%% %7d/%-7d %7.1f%% %5d" % (
        "total", total["lines_hit"], total["lines"], line_figure,
        total["branches_hit"], total["branches"], branch_figure, total["excluded"]))

    out.append("")
    out.append("cover points (hits per instance)")
    cover_hit = 0
    for name, line, label in sorted(cover_rows):
        row = cover_rows[(name, line, label)]
        cover_hit += row["count"] > 0
        out.append("  %-4s %8d  %s:%d %s (%s)" % ("HIT" if row["count"] else "MISS", row["count"],
                                                 name, line, label, ", ".join(sorted(row["instances"]))))
    cover_figure = percent(cover_hit, len(cover_rows))

    known = set(args.known_unmet.split())
    unknown = known - {"lines", "branches", "covers"}
    if unknown:
        raise ReportError("COV_KNOWN_UNMET names unknown measures: " + " ".join(sorted(unknown)))
    out.append("")
    out.append("least covered files (lines and branches together)")
    ranked = sorted([name for name in sources if per_file[name]["lines"]], key=lambda name: percent(
        per_file[name]["lines_hit"] + per_file[name]["branches_hit"],
        per_file[name]["lines"] + per_file[name]["branches"]))
    for name in ranked[:10]:
        row = per_file[name]
        out.append("  %-32s %7.1f%%" % (name, percent(row["lines_hit"] + row["branches_hit"],
                                                       row["lines"] + row["branches"])))

    out.append("")
    ok = True
    for name, label, value, hit, count in (
            ("lines", "line coverage", line_figure, total["lines_hit"], total["lines"]),
            ("branches", "branch coverage", branch_figure, total["branches_hit"], total["branches"]),
            ("covers", "cover points hit", cover_figure, cover_hit, len(cover_rows))):
        target = args.target if name != "covers" else 100.0
        text, good = verdict(name, value, target, known)
        ok = ok and good
        out.append("%-17s %6.1f%% (%d of %d, target %g%%) %s" % (label, value, hit, count, target, text))

    with open(args.out, "w") as handle:
        handle.write("\n".join(out) + "\n")
    sources_text = {}
    with open(args.uncovered, "w") as handle:
        for name, line, kind in sorted(uncovered):
            text = sources_text.setdefault(name, open(name).read().splitlines())
            handle.write("%s:%d %-9s %s\n" % (name, line, kind, text[line - 1].strip()))
    print("\n".join(out))
    return ok


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    select = commands.add_parser("filter")
    select.add_argument("--files", required=True)
    select.add_argument("--exclusions", required=True)
    select.add_argument("--out-rtl", required=True)
    select.add_argument("--out-excluded", required=True)
    select.add_argument("--out-cover", required=True)
    select.add_argument("dat", nargs="+")
    summary = commands.add_parser("report")
    summary.add_argument("--files", required=True)
    summary.add_argument("--info", required=True)
    summary.add_argument("--rtl-dat", required=True)
    summary.add_argument("--excluded-dat", required=True)
    summary.add_argument("--cover-dat", required=True)
    summary.add_argument("--sva", required=True)
    summary.add_argument("--target", type=float, required=True)
    summary.add_argument("--known-unmet", default="")
    summary.add_argument("--out", required=True)
    summary.add_argument("--uncovered", required=True)
    args = parser.parse_args()
    try:
        if args.command == "filter":
            filter_points(args)
            return 0
        return 0 if report(args) else 1
    except (ReportError, OSError, ValueError) as error:
        print("coverage: " + str(error))
        return 1


if __name__ == "__main__":
    sys.exit(main())
