# ============================================================================
# report.py : merge coverage data and check it against the targets
# ============================================================================

import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

COVER = Path(__file__).resolve().parent
DV = COVER.parent
ROOT = DV.parent

os.environ["SBR_COVERAGE"] = "1"
sys.path.insert(0, str(DV))
from test_top import BUILD, RUNS  # noqa: E402

TARGET = 90.0
WAIVERS = COVER / "waivers.tsv"
POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
# Counts are padded to the width of the widest
SUMMARY = re.compile(r"^\s*(?P<kind>line|branch)\s*:\s*[\d.]+% \(\s*(?P<hit>\d+)/\s*(?P<total>\d+)\)$")
# A label may stand on its own line above its property, as the formatter leaves it
LABEL = re.compile(r"^\s*(?P<name>c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
PREPROCESSOR_OPEN = re.compile(r"^\s*`if(n)?def\b")
PREPROCESSOR_CLOSE = re.compile(r"^\s*`endif\b")
ARMS = ("if", "else", "elsif", "case")


class CoverageError(Exception):
    pass


def fields(key):
    """Split a point key into its named fields."""
    values = {}
    for part in key.split("\x01"):
        if not part:
            continue
        name, separator, value = part.partition("\x02")
        if not separator:
            raise CoverageError(f"unparsed point key {key!r}")
        values[name] = value
    for name in ("f", "l", "t", "o"):
        if name not in values:
            raise CoverageError(f"point key without {name}: {key!r}")
    return values


def read_points(path):
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} is not a coverage data file")
    for text in lines[1:]:
        match = POINT.match(text)
        if not match:
            raise CoverageError(f"unparsed line in {path}: {text!r}")
        points.append((match["key"], fields(match["key"]), int(match["count"])))
    return points


def relative(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return path.as_posix()


# ============================================================================
# Waivers
# ============================================================================

def read_waivers():
    waivers = []
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        columns = text.split("\t")
        if len(columns) != 4 or not all(column.strip() for column in (columns[0], columns[1], columns[3])):
            raise CoverageError(f"{WAIVERS.name} line {number}: want file, start, end and reason")
        file_name, start, end, reason = (column.strip() for column in columns)
        if file_name == "file":
            continue
        waivers.append({"row": number, "file": file_name, "start": re.compile(start),
                        "arm": end == "arm",
                        "end": re.compile(end) if end not in ("", "-", "arm") else None,
                        "reason": reason, "points": 0})
    return waivers


def waived_lines(waiver, source):
    """Source lines of a waiver: each line matching start, through the line matching end."""
    text = source.read_text().splitlines()
    lines = set()
    number = 0
    # A start pattern with line breaks is matched against as many lines
    window = waiver["start"].pattern.count("\\n") + 1
    while number < len(text):
        if not waiver["start"].search("\n".join(text[number:number + window])):
            number += 1
            continue
        first = number
        if waiver["end"] is not None:
            # Preprocessor conditionals nest, so a region opened by one ends at its own `endif
            depth = 0
            for number in range(first, len(text)):
                line = text[number]
                depth += bool(PREPROCESSOR_OPEN.search(line)) - bool(PREPROCESSOR_CLOSE.search(line))
                if number > first and depth <= 0 and waiver["end"].search(line):
                    break
            else:
                raise CoverageError(f"{WAIVERS.name} line {waiver['row']}: region in "
                                    f"{source.name} from line {first + 1} has no end")
        lines.update(range(first + 1, number + 2))
        number += 1
    return lines


def span(text, line):
    """Source lines of a point, from its S field, or its own line."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        if not (first.isdigit() and (last.isdigit() or not last)):
            raise CoverageError(f"unparsed source span {text!r}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def waives(waiver, lines, line, comment, span_text):
    if waiver["arm"]:
        return comment in ARMS and bool(span(span_text, line) & lines)
    return line in lines


def waiver_map(waivers):
    """Waivers by file, each with the lines it covers there."""
    by_file = defaultdict(list)
    for waiver in waivers:
        sources = sorted(ROOT.glob(waiver["file"]))
        if not sources:
            raise CoverageError(f"{WAIVERS.name} line {waiver['row']}: no file {waiver['file']}")
        for source in sources:
            lines = waived_lines(waiver, source)
            if lines:
                by_file[source.relative_to(ROOT).as_posix()].append((waiver, lines))
    return by_file


# ============================================================================
# Merge, filter and summarize
# ============================================================================

def data_files():
    files = []
    missing = []
    for runs in RUNS.values():
        for run in runs:
            path = run.directory / "coverage.dat"
            (files if path.exists() else missing).append(path)
    if missing:
        raise CoverageError("no coverage data from " + ", ".join(str(path) for path in missing))
    if not files:
        raise CoverageError("no top-level test ran")
    return files


def tool(arguments):
    run = subprocess.run(["verilator_coverage"] + arguments, capture_output=True, text=True,
                         cwd=ROOT)
    if run.returncode != 0:
        raise CoverageError(f"verilator_coverage {' '.join(arguments[:2])} failed:\n"
                            f"{run.stdout}{run.stderr}")
    return run.stdout


def summary(output):
    figures = {}
    for text in output.splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match["kind"]] = (int(match["hit"]), int(match["total"]))
    if set(figures) != {"line", "branch"}:
        raise CoverageError("verilator_coverage summary not understood:\n" + output)
    return figures


def cover_labels():
    labels = {}
    for path in sorted(COVER.glob("*.sv")):
        for match in LABEL.finditer(path.read_text()):
            labels[match["name"]] = path.name
    if not labels:
        raise CoverageError("no cover point found under dv/cover")
    return labels


def main():
    merged = BUILD / "merged.dat"
    rtl_only = BUILD / "rtl.dat"
    annotate = BUILD / "annotate"
    tool(["--write", str(merged)] + [str(path) for path in data_files()])
    points = read_points(merged)

    waivers = read_waivers()
    by_file = waiver_map(waivers)

    # Points of one source location merge across builds and parameter sets, so a line
    # counts once and is covered when any build covers it
    located = defaultdict(int)
    covers = defaultdict(int)
    for _key, values, count in points:
        file_name = relative(values["f"])
        kind = values["t"]
        if kind == "user":
            if file_name.startswith("dv/cover/"):
                covers[values["o"]] += count
            continue
        if kind not in ("line", "branch") or not file_name.startswith("rtl/"):
            continue
        located[(file_name, int(values["l"]), values.get("n", ""), kind, values["o"],
                 values.get("S", ""))] += count

    kept = []
    own = {"line": [0, 0], "branch": [0, 0]}
    missed = []
    for (file_name, line, column, kind, comment, span_text), count in sorted(located.items()):
        waiver = next((w for w, lines in by_file[file_name]
                       if waives(w, lines, line, comment, span_text)), None)
        if waiver is not None:
            waiver["points"] += 1
            continue
        module = Path(file_name).stem
        key = "".join(f"\x01{name}\x02{value}" for name, value in (
            ("f", file_name), ("l", line), ("n", column), ("t", kind),
            ("page", f"v_{kind}/{module}"), ("o", comment), ("S", span_text), ("h", module)))
        kept.append((key, count))
        own[kind][1] += 1
        if count:
            own[kind][0] += 1
        else:
            missed.append(f"{file_name}:{line}\t{kind}\t{comment}")

    with open(rtl_only, "w") as data:
        data.write("# SystemC::Coverage-3\n")
        for key, count in kept:
            data.write(f"C '{key}' {count}\n")
    figures = summary(tool(["--annotate", str(annotate), str(rtl_only)]))
    for kind in ("line", "branch"):
        if figures[kind] != tuple(own[kind]):
            raise CoverageError(f"{kind} points counted here {own[kind]} but by "
                                f"verilator_coverage {figures[kind]}")
    (BUILD / "uncovered.txt").write_text("".join(f"{text}\n" for text in sorted(missed)))

    # Report
    failed = False
    print("coverage of rtl/, every build merged")
    for kind in ("line", "branch"):
        hit, total = figures[kind]
        percent = 100.0 * hit / total if total else 0.0
        verdict = "pass" if total and percent >= TARGET else "FAIL"
        failed |= verdict == "FAIL"
        print(f"  {kind:<8} {percent:6.2f}%  {hit:>6} of {total:<6} target {TARGET:.0f}%  {verdict}")
    print(f"  uncovered points in {BUILD / 'uncovered.txt'}, annotated sources in {annotate}")

    print("waivers")
    for waiver in waivers:
        print(f"  {waiver['file']:<28} {waiver['points']:>4} points  {waiver['start'].pattern}")
        if waiver["points"] == 0:
            print(f"    FAIL: row {waiver['row']} of {WAIVERS.name} waives nothing")
            failed = True

    labels = cover_labels()
    absent = sorted(set(labels) - set(covers))
    misses = sorted(name for name in labels if name in covers and covers[name] == 0)
    print(f"cover points: {len(labels) - len(absent) - len(misses)} of {len(labels)} hit")
    for name in absent:
        print(f"  FAIL: {name} ({labels[name]}) has no coverage data")
    for name in misses:
        print(f"  MISS: {name} ({labels[name]})")
    failed |= bool(absent or misses)
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: FAIL: {error}")
        sys.exit(1)
