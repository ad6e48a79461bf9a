#!/usr/bin/env python3
# Usage: dv/mutants/draw.py [--out FILE] [--list] [--file PATH ...] [--add UNIT:CLASS ...]
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SEED = "apeldoorn-dsss mutants"

# QUOTAS (control, datapath)
QUOTA = {
    "frontend": (1, 2),
    "codegen": (2, 2),
    "acq": (2, 2),
    "dll": (2, 2),
    "carrier": (2, 2),
    "symsync": (2, 2),
    "supervisor": (3, 0),
    "hostif": (1, 3),
}

# TEST PER FILE
DEFAULT_TEST = {
    "frontend": "frontend.tone",
    "codegen": "codegen.design_point",
    "acq": "acq.detect",
    "dll": "dll.track_aid",
    "carrier": "carrier_smoke.pullin_60",
    "symsync": "symsync_smoke.chain_offset_375",
    "supervisor": "top.top_chain_60dbhz",
    "hostif": "hostif_smoke.register_access",
}
FILE_TEST = {
    "apd_codegen_chips.sv": "codegen.truncated",
    "apd_codegen_shape.sv": "codegen.rate_5",
    "apd_acq_holdin.sv": "acq.holdin",
    "apd_acq_handover.sv": "acq.handover_closed_rate",
    "apd_acq_divider.sv": "acq.handover_closed_rate",
    "apd_codegen_coast.sv": "codegen.coast",
    "apd_supervisor_telemetry.sv": "supervisor.telemetry",
    "apd_hostif_config.sv": "hostif_smoke.apply",
    "apd_hostif_control.sv": "hostif_smoke.interrupt",
    "apd_hostif_stream.sv": "hostif_smoke.stream",
}

CONTROL_WORDS = set("""
    state count counter cnt ptr en enable valid tvalid ready done start busy lock locked wrap entry
    restart flag irq error err timeout timed wait prescale pass index select sel mode push pop full
    empty load step strobe clear update fire armed primed hold miss misses detect verify settled
    slot first last tick bank addr active open apply flush abort run dump watch lost went cause idle
    write mapped refused rise capture access arrive hits quiet off track seen missing settle fill id
    offer bin block""".split())
ENABLE_WORDS = set("""
    en enable valid tvalid ready load push pop start step strobe clear update advance fire dump
    apply flush""".split())
BOOLEAN = re.compile(r"==|!=|<=|>=|&&|\|\||(?<![<-])<(?![<=])|(?<![>-])>(?![>=])|^\s*!|^\s*1'b[01]\s*;")


def name_words(name):
    return [word for word in re.split(r"[_.\d]+", name.lower()) if word]


def is_enable(name):
    words = [word for word in name_words(name or "") if word not in ("q", "d", "n", "next")]
    return bool(words) and words[-1] in ENABLE_WORDS


SKIP_LINE = re.compile(
    r"^\s*(//|module\b|endmodule|import\b|input\b|output\b|inout\b|parameter\b|\)|\(|begin\b|end\b|"
    r"endcase|always|for\b|generate|endgenerate|genvar|function|endfunction|return\b|typedef|"
    r"localparam\b|unique\b|case\b|default\s*:\s*;|`|\.)")
DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|[a-z_]+_[te])\b[^=]*;")
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?(?:[\w']+\s*:\s*)?)([A-Za-z_{][^=<>!;?]*?)\s*(<=|=)(?!=)(.*)$")
IF_LINE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")


def draw_bytes(seed):
    return hashlib.shake_256(seed.encode()).digest(1 << 16)


def unbracketed(text):
    """Mask of positions that may change, so that slices, cast widths and repeat counts stay untouched."""
    mask = [True] * len(text)
    depth = 0
    for position, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth:
            mask[position] = False
        if char == "]":
            depth -= 1
    for position, char in enumerate(text):
        if char == "(":
            stop = closing(text, position)
            if stop is not None and text[stop + 1:stop + 2] in ("'", "{"):
                mask[position:stop + 1] = [False] * (stop + 1 - position)
    return mask


def find(text, pattern, start=0):
    mask = unbracketed(text)
    for match in re.finditer(pattern, text[start:]):
        if mask[start + match.start()]:
            return start + match.start(), start + match.end()
    return None


def closing(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] in "([{":
            depth += 1
        elif text[position] in ")]}":
            depth -= 1
            if depth == 0:
                return position
    return None


# OPERATORS
def swap_equality(text):
    hit = find(text, r"(?<![=!<>])(==|!=)(?![=?])")
    if hit:
        new = "!=" if text[hit[0]:hit[1]] == "==" else "=="
        return text[:hit[0]] + new + text[hit[1]:]


def mirror_relation(text):
    hit = find(text, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])")
    if hit:
        old = text[hit[0]:hit[1]]
        new = {"<": ">", "<=": ">=", ">": "<", ">=": "<="}[old]
        return text[:hit[0]] + new + text[hit[1]:]


def swap_logical(text):
    hit = find(text, r"&&|\|\|")
    if hit:
        new = "||" if text[hit[0]:hit[1]] == "&&" else "&&"
        return text[:hit[0]] + new + text[hit[1]:]


def swap_branches(text):
    if text.count("?") != 1:
        return None
    mark = text.index("?")
    depth, colon = 0, None
    for position in range(mark + 1, len(text)):
        char = text[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif char == ":" and depth == 0:
            colon = position
            break
    if colon is None:
        return None
    end = colon + 1
    depth = 0
    while end < len(text):
        char = text[end]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif char in ";," and depth == 0:
            break
        end += 1
    then_branch, else_branch = text[mark + 1:colon], text[colon + 1:end]
    if not then_branch.strip() or not else_branch.strip():
        return None
    return text[:mark + 1] + " " + else_branch.strip() + " : " + then_branch.strip() + text[end:]


def swap_sign(text):
    hit = find(text, r"(?<=[\w)\]]) *[+-](?![+:=-])")
    if hit:
        position = hit[1] - 1
        new = "-" if text[position] == "+" else "+"
        return text[:position] + new + text[position + 1:]


def swap_bitwise(text):
    hit = find(text, r"(?<![&|])[&|](?![&|=])")
    if hit:
        new = "|" if text[hit[0]] == "&" else "&"
        return text[:hit[0]] + new + text[hit[1]:]


def drop_term(text):
    hit = find(text, r"[~!](?!=)")
    if hit:
        return text[:hit[0]] + text[hit[1]:]
    hit = find(text, r" *(<<<|>>>|<<|>>) *[\w']+")
    if hit:
        return text[:hit[0]] + text[hit[1]:]


def bump_constant(text):
    hit = find(text, r"(?<![\w$])(\d+)?'([sS]?)([dhbDHB])([0-9a-fA-F_]+)|'[01](?!\w)|(?<![\w'$.])\d+(?![\w'.])")
    if not hit:
        return None
    literal = text[hit[0]:hit[1]]
    sized = re.fullmatch(r"(\d+)?'([sS]?)([dhbDHB])([0-9a-fA-F_]+)", literal)
    if literal in ("'0", "'1"):
        new = "'1" if literal == "'0" else "'0"
    elif sized:
        width, signed, base, digits = sized.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if width and value >= 1 << int(width):
            value = 0
        body = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base.lower()]
        new = (width or "") + "'" + signed + base + body
    else:
        new = str(int(literal) + 1)
    return text[:hit[0]] + new + text[hit[1]:]


OPERATORS = [swap_equality, mirror_relation, swap_logical, swap_branches, swap_sign, swap_bitwise,
             drop_term, bump_constant]


def mutate(line, target):
    """Returns (operator, new line) for the first operator that applies."""
    condition = IF_LINE.match(line)
    if condition:
        start = condition.end() - 1
        stop = closing(line, start)
        if stop is None:
            head, region, tail = line[:start + 1], line[start + 1:], ""
        else:
            head, region, tail = line[:start + 1], line[start + 1:stop], line[stop:]
        for operator in OPERATORS[:6]:
            new = operator(region)
            if new is not None:
                return operator.__name__, head + new + tail
        if stop is not None:
            return "invert_condition", head + "!(" + region + ")" + tail
        return None
    assignment = ASSIGN.match(line)
    if assignment:
        head = line[:assignment.start(4)]
        region = assignment.group(4)
        if is_enable(target) and region.strip() not in ("1'b1;", "'1;"):
            enable = ("stick_enable", head + " 1'b1;")
        else:
            enable = None
    else:
        head, region, enable = "", line, None
    for operator in OPERATORS:
        if operator is drop_term and enable:
            return enable
        new = operator(region)
        if new is not None and new != region:
            return operator.__name__, head + new
    return enable


def candidates(root):
    """Yields (unit, file, number, class, old, new, operator) for every line that takes a fault."""
    for unit in sorted(QUOTA):
        folder = os.path.join(root, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv") or "rom" in name:
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(root, path)) as handle:
                lines = handle.read().split("\n")
            reset_depth, target, in_condition = 0, None, False
            for number, line in enumerate(lines, 1):
                code = line.split("//")[0].rstrip()
                stripped = code.strip()

                # Reset branches are left out
                if re.match(r"^\s*if\s*\(\s*!rst_n\s*\)", code):
                    reset_depth = 1 if re.search(r"\bbegin\b", code) else -1
                    continue
                if reset_depth < 0:
                    reset_depth = 0 if code.endswith(";") else -1
                    continue
                if reset_depth > 0:
                    for token in re.findall(r"\b(begin|end)\b", code):
                        reset_depth += 1 if token == "begin" else -1
                        if reset_depth == 0:
                            break
                    if reset_depth > 0 or not re.search(r"\bif\s*\(", code):
                        continue

                # Statement context
                continuation = target is not None or in_condition
                assignment = ASSIGN.match(code)
                if not continuation and assignment and not stripped.startswith(("if", "else", "end", "for")):
                    target = re.sub(r"\[.*", "", assignment.group(2)).strip()
                if not stripped or (SKIP_LINE.match(code) and not continuation) or DECLARATION.match(code):
                    if code.endswith(";"):
                        target = None
                    continue
                if IF_LINE.match(code) or in_condition:
                    in_condition = not re.search(r"\bbegin\b|;", code)
                    kind = "control"
                elif target is not None:
                    region = assignment.group(4) if assignment and not continuation else code
                    control = any(word in CONTROL_WORDS for word in name_words(target))
                    kind = "control" if control or BOOLEAN.search(region) else "datapath"
                else:
                    continue
                result = mutate(code, None if continuation and not in_condition else target)
                if code.endswith(";"):
                    target = None
                if result is None:
                    continue
                operator, new = result
                new = new + line[len(code):]
                if new != line:
                    yield unit, path, number, kind, line.strip(), new.strip(), operator


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(draw_bytes(seed))
        source.flush()
        text = "\n".join(items) + "\n"
        result = subprocess.run(["shuf", "--random-source=" + source.name], input=text,
                                capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    parser.add_argument("--add", nargs="*", default=[], help="append one row of each UNIT:CLASS to the table")
    parser.add_argument("--file", nargs="*", default=[], help="draw only from these RTL files")
    options = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    os.chdir(root)

    pool = [row for row in candidates(root) if not options.file or row[1] in options.file]
    if options.list:
        for row in pool:
            print("\t".join(str(field) for field in row))
        return 0

    # EXISTING TABLE
    taken, rows = set(), 0
    if os.path.exists(options.out):
        if not options.add:
            sys.exit(f"{options.out} exists; the draw is made once, later draws use --add")
        with open(options.out) as handle:
            for line in handle:
                if line.startswith("#") or line.startswith("id\t"):
                    continue
                fields = line.rstrip("\n").split("\t")
                taken.add((fields[2], fields[5]))
                rows = max(rows, int(fields[0].lstrip("m")))

    # DRAW
    keys = [f"{unit}\t{kind}\t{path}\t{number}" for unit, path, number, kind, old, _, _ in pool
            if (path, old) not in taken]
    chosen = []
    for unit, (control, datapath) in QUOTA.items():
        for kind, count in (("control", control), ("datapath", datapath)):
            if not options.add:
                lines = [key for key in keys if key.startswith(f"{unit}\t{kind}\t")]
                chosen += shuffled(lines, f"{SEED} {unit} {kind}")[:count]
    for index, group in enumerate(options.add):
        unit, kind = group.split(":")
        lines = [key for key in keys if key.startswith(f"{unit}\t{kind}\t") and key not in chosen]
        chosen += shuffled(lines, f"{SEED} add {rows + index}")[:1]

    by_key = {f"{row[0]}\t{row[3]}\t{row[1]}\t{row[2]}": row for row in pool}
    mode = "a" if options.add else "w"
    with open(options.out, mode) as table:
        if not options.add:
            table.write("# Deliberate one-line RTL faults for mutation testing. run.sh applies each one to a copy\n")
            table.write("# of the repository under the build folder, never to the RTL itself.\n")
            table.write("id\tunit\tfile\tline\tclass\told\tnew\ttest\n")
        for index, key in enumerate(chosen, rows + 1):
            unit, path, number, kind, old, new, _ = by_key[key]
            test = FILE_TEST.get(os.path.basename(path), DEFAULT_TEST[unit])
            table.write(f"m{index:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t{test}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
