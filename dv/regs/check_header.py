#!/usr/bin/env python3
# =============================================================================
# check_header.py : compare the C register header with the packages
# =============================================================================
"""Exit 1 unless every constant of sw/include/ipk_regs.h matches the packages.

Offsets, fields and reset values come from rtl/ipk_reg_pkg.sv, job types and
status codes from the enums of rtl/ipk_pkg.sv. A header macro X matches the
package name X with the prefix IPK_ removed.
"""

import argparse
import re
import sys

# Package constants that software does not need
DERIVED = {"PAGE_AW"}
INTERNAL = {"OP_SLOT_PREP"}
ENUMS = ("job_op_e", "status_e")

SV_LITERAL = re.compile(r"^(?:(\d+)?'([hdbHDB]))?([0-9a-fA-F_]+)$")
SV_PARAM = re.compile(r"^\s*localparam\s+[^=]*?\b([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);")
SV_MEMBER = re.compile(r"^\s*([A-Z][A-Z0-9_]*)\s*=\s*([^,\s]+)\s*,?\s*$")
C_DEFINE = re.compile(r"^#define\s+(IPK_[A-Z0-9_]+)\s+(0x[0-9A-Fa-f]+|\d+)[uU]?\s*$")


def sv_value(text):
    match = SV_LITERAL.match(text.strip())
    if not match:
        raise ValueError(f"unparsed value {text!r}")
    base = {"h": 16, "d": 10, "b": 2}.get((match.group(2) or "d").lower())
    return int(match.group(3).replace("_", ""), base)


def read_reg_pkg(path, errors):
    values = {}
    for number, line in enumerate(open(path, encoding="ascii"), 1):
        if "localparam" not in line:
            continue
        match = SV_PARAM.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed localparam")
            continue
        name, text = match.groups()
        if name in DERIVED:
            continue
        try:
            values[name] = sv_value(text)
        except ValueError as error:
            errors.append(f"{path}:{number}: {error}")
    return values


def read_enums(path, errors):
    values = {}
    inside = False
    for number, line in enumerate(open(path, encoding="ascii"), 1):
        if re.match(r"^\s*typedef\s+enum\b", line):
            inside = True
            members = {}
            continue
        if not inside:
            continue
        closing = re.match(r"^\s*}\s*(\w+)\s*;", line)
        if closing:
            inside = False
            if closing.group(1) in ENUMS:
                values.update(members)
            continue
        match = SV_MEMBER.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed enum member")
            continue
        name, text = match.groups()
        if name in INTERNAL:
            continue
        try:
            members[name] = sv_value(text)
        except ValueError as error:
            errors.append(f"{path}:{number}: {error}")
    return values


def read_header(path, errors):
    values = {}
    continued = False
    for number, line in enumerate(open(path, encoding="ascii"), 1):
        stripped = line.rstrip("\n")
        if continued:
            continued = stripped.endswith("\\")
            continue
        if not stripped.startswith("#define"):
            continue
        continued = stripped.endswith("\\")
        if re.match(r"^#define\s+\w+\(", stripped) or re.match(r"^#define\s+IPK_REGS_H\s*$", stripped):
            continue
        match = C_DEFINE.match(stripped)
        if not match:
            errors.append(f"{path}:{number}: unparsed define")
            continue
        values[match.group(1)[len("IPK_"):]] = int(match.group(2), 0)
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reg-pkg", default="rtl/ipk_reg_pkg.sv")
    parser.add_argument("--pkg", default="rtl/ipk_pkg.sv")
    parser.add_argument("--header", default="sw/include/ipk_regs.h")
    args = parser.parse_args()

    errors = []
    package = read_reg_pkg(args.reg_pkg, errors)
    package.update(read_enums(args.pkg, errors))
    header = read_header(args.header, errors)

    for name in sorted(set(package) - set(header)):
        errors.append(f"missing in header: IPK_{name}")
    for name in sorted(set(header) - set(package)):
        errors.append(f"missing in packages: {name}")
    for name in sorted(set(package) & set(header)):
        if package[name] != header[name]:
            errors.append(f"IPK_{name}: header {header[name]:#x}, package {package[name]:#x}")

    if not package or not header:
        errors.append("no constants read")
    for error in errors:
        print(error)
    passed = sum(1 for name in set(package) & set(header) if package[name] == header[name])
    print(f"{passed} passed, {len(errors)} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
