#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

LIMIT = 90.0
BRANCH_KINDS = ("if", "else", "cond_then", "cond_else")


def relative(path, root):
    path = str(path)
    if path.startswith(root + "/"):
        return path[len(root) + 1:]
    return path


def in_scope(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macro_models/")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def read_lines(info_path, root):
    """Returns {file: {line: hits}} from the DA records of lcov text."""
    lines = collections.defaultdict(dict)
    source = None
    for text in pathlib.Path(info_path).read_text().splitlines():
        if text.startswith("SF:"):
            source = relative(text[3:], root)
        elif text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            key = int(number)
            lines[source][key] = max(lines[source].get(key, 0), int(hits))
        elif text == "end_of_record":
            source = None
        elif not text.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:")) and text:
            sys.exit(f"unparsed line in {info_path}: {text}")
    return lines


def read_points(data_path, root):
    """Returns the branch points {(file, line, column, kind): hits} and the cover property points
    {(file, label): hits}, each summed over instances and testbenches."""
    branches = collections.Counter()
    covers = collections.Counter()
    for text in pathlib.Path(data_path).read_text(errors="replace").splitlines():
        if text.startswith("#") or not text:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            sys.exit(f"unparsed line in {data_path}: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        page = fields.get("page", "")
        source = relative(fields["f"], root)
        if page.startswith("v_branch/"):
            if fields["o"] not in BRANCH_KINDS:
                sys.exit(f"unknown branch kind {fields['o']} in {data_path}")
            key = (source, int(fields["l"]), int(fields["n"]), fields["o"])
            branches[key] += int(match.group(2))
        elif page.startswith("v_user/"):
            covers[(source, fields["o"])] += int(match.group(2))
    return branches, covers


def declared_covers(root):
    """Returns every labelled cover property in dv/checkers, as (file, label)."""
    declared = []
    for path in sorted(pathlib.Path(root, "dv/checkers").glob("*.sv")):
        text = path.read_text()
        labels = re.findall(r"(\w+)\s*:\s*cover\s+property", text)
        if len(labels) != len(re.findall(r"\bcover\s+property", text)):
            sys.exit(f"{relative(path, root)}: every cover property needs a label")
        declared += [(relative(path, root), label) for label in labels]
    return declared


def read_exclusions(path, root):
    """Returns {(file, line, kind): entry index}. An entry is FILE KIND SOURCE-TEXT, then an
    indented reason."""
    entries = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        if text[0].isspace():
            if not entries:
                sys.exit(f"{path}:{number}: reason without an entry")
            entries[-1]["reason"] += text.strip() + " "
            continue
        parts = text.split(None, 2)
        if len(parts) != 3 or parts[1] not in ("file", "line") + BRANCH_KINDS:
            sys.exit(f"{path}:{number}: expected FILE KIND SOURCE-TEXT")
        entries.append({"file": parts[0], "kind": parts[1], "text": parts[2].strip(),
                        "where": f"{path}:{number}", "reason": ""})
    excluded = {}
    for index, entry in enumerate(entries):
        if not entry["reason"].strip():
            sys.exit(f"{entry['where']}: exclusion without a reason")
        source = pathlib.Path(root, entry["file"])
        if not source.exists():
            sys.exit(f"{entry['where']}: no file {entry['file']}")
        found = [n for n, t in enumerate(source.read_text().splitlines(), 1)
                 if t.strip() == entry["text"]]
        if not found:
            sys.exit(f"{entry['where']}: source text not found in {entry['file']}")
        if entry["kind"] == "file":
            excluded[(entry["file"], 0, "file")] = index
            continue
        for line in found:
            excluded[(entry["file"], line, entry["kind"])] = index
    return excluded, entries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()
    root = str(pathlib.Path(args.root).resolve())

    lines = read_lines(args.info, root)
    branches, points = read_points(args.data, root)
    excluded, entries = read_exclusions(args.exclusions, root)

    # Every RTL source with a process must have been elaborated by some testbench
    used = set()
    missing = []
    for path in sorted(pathlib.Path(root, "rtl").rglob("*.sv")):
        source = relative(path, root)
        if (source, 0, "file") in excluded:
            used.add(excluded[(source, 0, "file")])
        elif (in_scope(source) and source not in lines and not source.endswith("_pkg.sv")
                and re.search(r"\balways", path.read_text())):
            missing.append(source)

    # LINES AND BRANCHES
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    uncovered = []
    for source in sorted(s for s in lines if in_scope(s) and (s, 0, "file") not in excluded):
        text = pathlib.Path(root, source).read_text().splitlines()
        row = totals[unit_of(source)]
        for line, hits in sorted(lines[source].items()):
            if (source, line, "line") in excluded:
                used.add(excluded[(source, line, "line")])
                row[4] += 1
                continue
            row[1] += 1
            if hits:
                row[0] += 1
            else:
                uncovered.append((source, line, "line", text[line - 1].strip()))
        for (_, line, _, kind), hits in sorted(b for b in branches.items() if b[0][0] == source):
            for key in ((source, line, "line"), (source, line, kind)):
                if key in excluded:
                    used.add(excluded[key])
                    row[4] += 1
                    break
            else:
                row[3] += 1
                if hits:
                    row[2] += 1
                else:
                    uncovered.append((source, line, kind, text[line - 1].strip()))

    # COVER POINTS
    declared = declared_covers(root)
    never = [point for point in declared if points.get(point, 0) == 0]

    # REPORT
    failures = []
    print(f"{'unit':<12} {'lines':>16} {'branches':>16} {'excluded':>9}")
    grand = [0, 0, 0, 0, 0]
    for unit in sorted(totals):
        row = totals[unit]
        grand = [a + b for a, b in zip(grand, row)]
        figures = (percent(row[0], row[1]), percent(row[2], row[3]))
        print(f"{unit:<12} {row[0]:>5}/{row[1]:<5} {figures[0]:5.1f}% "
              f"{row[2]:>5}/{row[3]:<5} {figures[1]:5.1f}% {row[4]:>9}")
        if min(figures) < LIMIT:
            failures.append(f"{unit} below {LIMIT:.0f} %")
    figures = (percent(grand[0], grand[1]), percent(grand[2], grand[3]))
    print(f"{'total':<12} {grand[0]:>5}/{grand[1]:<5} {figures[0]:5.1f}% "
          f"{grand[2]:>5}/{grand[3]:<5} {figures[1]:5.1f}% {grand[4]:>9}")
    if min(figures) < LIMIT:
        failures.append(f"total below {LIMIT:.0f} %")

    hit = len(declared) - len(never)
    print(f"cover points hit: {hit} of {len(declared)}")
    for source, label in never:
        failures.append(f"cover point never hit: {source} {label}")

    for source in missing:
        failures.append(f"no coverage data for {source}")
    for index, entry in enumerate(entries):
        if index not in used:
            failures.append(f"{entry['where']}: exclusion matches no coverage point")

    with open(args.uncovered, "w") as report:
        for source, line, kind, text in uncovered:
            report.write(f"{source}:{line} {kind:<9} {text}\n")
        for source, label in never:
            report.write(f"{source} cover {label}\n")
    print(f"{len(uncovered)} uncovered points listed in {args.uncovered}")

    for failure in failures:
        print(f"FAILED: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
