#!/usr/bin/env python3
# usage: mutants/schema.py table source_dir copy_dir [id...]
#   copy of the RTL in which each row's line takes its new text under +MUTANT=<id> (m<n> and rm<n>
#   for the home slice, c<n> and rc<n> for the cluster cache); exits 3 when a row's old text does
#   not match exactly one line, and 1 on any other failure

import re
import shutil
import sys
from pathlib import Path

SELECT = "mutant_select"
OPEN = "([{"
CLOSE = ")]}"


def normal(line):
    return line.split("//", 1)[0].strip()


def select(prefix, number):
    return f"({SELECT}_{prefix} == {number})"


def balanced(text):
    depth = 0
    for char in text:
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


# if and else if lines
def condition(old, new, chosen):
    pattern = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)(?:\s*begin)?)$")
    old_match = pattern.match(old)
    new_match = pattern.match(new)
    if not old_match or not new_match:
        return None
    if old_match.group(1) != new_match.group(1) or old_match.group(3) != new_match.group(3):
        return None
    old_cond, new_cond = old_match.group(2), new_match.group(2)
    if not balanced(old_cond) or not balanced(new_cond):
        return None
    return f"{old_match.group(1)}{chosen} ? ({new_cond}) : ({old_cond}){old_match.group(3)}"


# continuous assignment on one line
def assignment(old, new, chosen):
    pattern = re.compile(r"^(assign\s+[^=]*[^=!<>]\s*=)(?!=)\s*(.*);$")
    old_match = pattern.match(old)
    new_match = pattern.match(new)
    if not old_match or not new_match or old_match.group(1) != new_match.group(1):
        return None
    return f"{old_match.group(1)} {chosen} ? ({new_match.group(2)}) : ({old_match.group(2)});"


# procedural statement on one line, case label included
def statement(old, new, chosen):
    label = re.compile(r"^([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*\s*:\s+)(?!:)")
    target = re.compile(r"^[A-Za-z_][\w.]*(\[[^;]*?\])*(\.[A-Za-z_]\w*(\[[^;]*?\])*)*\s*(<=|=)(?!=)")
    head = ""
    old_label = label.match(old)
    new_label = label.match(new)
    if old_label or new_label:
        if not old_label or not new_label or old_label.group(1) != new_label.group(1):
            return None
        head = old_label.group(1)
        old, new = old[len(head):], new[len(head):]
    if not (old.endswith(";") and new.endswith(";")):
        return None
    if not target.match(old) or not target.match(new):
        return None
    if re.match(r"^(if|for|else|return|case|assign|begin|end)\b", old):
        return None
    return f"{head}if {chosen} {new} else {old}"


# any other line, such as a continuation line, selects the smallest operand around the change
def operand(old, new, chosen):
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    if prefix == len(old) == len(new):
        return None

    # widen over identifier and operator characters cut by the change
    while prefix > 0 and (old[prefix - 1].isalnum() or old[prefix - 1] in "_'=!<>&|"):
        prefix -= 1
    while suffix > 0 and (old[len(old) - suffix].isalnum() or old[len(old) - suffix] in "_'=!<>&|"):
        suffix -= 1

    # left to an unmatched opening bracket or a separator at the same depth
    depth = 0
    start = prefix
    while start > 0:
        char = old[start - 1]
        if char in CLOSE:
            depth += 1
        elif char in OPEN:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and char in ",;?:":
            break
        elif depth == 0 and char == "=" and old[start - 2:start - 1] not in ("=", "!", "<", ">") \
                and old[start:start + 1] != "=":
            break
        start -= 1

    # right to an unmatched closing bracket or a separator at the same depth
    depth = 0
    end = len(old) - suffix
    while end < len(old):
        char = old[end]
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and char in ",;?:":
            break
        end += 1

    tail = len(old) - end
    old_part = old[start:end].strip()
    new_part = new[start:len(new) - tail].strip()
    if not old_part or not balanced(old_part) or not balanced(new_part):
        return None
    if new[:start] != old[:start] or new[len(new) - tail:] != old[end:]:
        return None
    lead = old[:start]
    if lead and not lead.endswith((" ", "(")):
        lead += " "
    trail = old[end:]
    return f"{lead}({chosen} ? ({new_part}) : ({old_part})){trail}"


def schema(old, new, chosen):
    for rule in (condition, assignment, statement, operand):
        text = rule(old, new, chosen)
        if text is not None:
            return rule.__name__, text
    return None, None


def declare(lines):
    """Index after the port list of the first module, where the select variable is placed."""
    in_module = False
    for index, line in enumerate(lines):
        text = normal(line)
        if re.match(r"^module\b", text):
            in_module = True
        elif in_module and re.match(r"^\)\s*;", text):
            return index + 1
    return None


def main():
    if len(sys.argv) < 4:
        print("usage: mutants/schema.py table source_dir copy_dir [id...]", file=sys.stderr)
        return 1
    table, source, copy = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    wanted = set(sys.argv[4:])

    rows = []
    header = None
    for line in table.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        row = dict(zip(header, fields))
        if not wanted or row["id"] in wanted:
            rows.append(row)

    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(source, copy)

    gone = False
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)

    for name, file_rows in sorted(by_file.items()):
        # each table reads its own plusarg, and no prefix starts another, so tables may share a file
        path = copy / Path(name).relative_to("rtl")
        if not path.exists():
            for row in file_rows:
                print(f"{row['id']} GONE {name} missing")
            gone = True
            continue
        lines = path.read_text().splitlines()
        prefixes = set()
        for row in file_rows:
            prefix = re.match(r"^[a-z]*", row["id"]).group(0)
            number = int(row["id"][len(prefix):])
            found = [i for i, line in enumerate(lines) if normal(line) == row["old"]]
            if len(found) != 1:
                print(f"{row['id']} GONE old text found {len(found)} times in {name}")
                gone = True
                continue
            rule, text = schema(row["old"], row["new"], select(prefix, number))
            if text is None:
                print(f"{row['id']} GONE no selectable form for the new text")
                gone = True
                continue
            indent = re.match(r"^\s*", lines[found[0]]).group(0)
            lines[found[0]] = indent + text
            prefixes.add(prefix)
            print(f"{row['id']} {rule} {name}:{found[0] + 1}")
        if prefixes:
            at = declare(lines)
            if at is None:
                print(f"schema: no module port list in {name}", file=sys.stderr)
                return 1
            declarations = [""]
            for prefix in sorted(prefixes):
                declarations += [
                    f"  int unsigned {SELECT}_{prefix};",
                    f"  initial if (!$value$plusargs(\"MUTANT={prefix}%d\", {SELECT}_{prefix})) {SELECT}_{prefix} = 0;",
                ]
            lines[at:at] = declarations
            path.write_text("\n".join(lines) + "\n")
    return 3 if gone else 0


if __name__ == "__main__":
    sys.exit(main())
