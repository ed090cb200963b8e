#!/usr/bin/env python3
import re
import sys

REGISTER_BITS = 32
USAGE = "usage: check_header.py PACKAGE HEADER [--self-test]"


class ParseError(Exception):
    pass


def macro_name(name):
    return "PLT_" + re.sub(r"(?<!^)(?=[A-Z])", "_", name).upper()


def strip_sv_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def sv_number(text):
    text = text.strip().replace("_", "")
    based = re.fullmatch(r"(\d+)?'([hHdDbBoO])([0-9a-fA-F]+)", text)
    if based:
        radix = {"h": 16, "d": 10, "b": 2, "o": 8}[based.group(2).lower()]
        return int(based.group(3), radix)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ParseError(f"cannot evaluate '{text}'")


def add(table, name, value, origin):
    if name in table:
        raise ParseError(f"{name} defined twice ({origin})")
    table[name] = value


# A localparam CtrlAddr becomes PLT_CTRL_ADDR, and a field dead_time of coinc_reg_t becomes
# PLT_COINC_DEAD_TIME_SHIFT and PLT_COINC_DEAD_TIME_MASK (mask in place). Reserved fields are skipped.
def parse_package(text):
    text = strip_sv_comments(text)
    expected = {}

    for match in re.finditer(r"\blocalparam\b([^=;]*?)\b(\w+)\s*=\s*([^;]+);", text):
        name, value = match.group(2), match.group(3)
        add(expected, macro_name(name), sv_number(value), name)

    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        body, type_name = match.group(1), match.group(2)
        if not type_name.endswith("_reg_t"):
            raise ParseError(f"struct {type_name} is not named <group>_reg_t")
        prefix = "PLT_" + type_name[: -len("_reg_t")].upper()

        fields = []
        for declaration in body.split(";"):
            declaration = declaration.strip()
            if not declaration:
                continue
            field = re.fullmatch(r"logic\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(\w+)", declaration)
            if not field:
                raise ParseError(f"cannot parse field '{declaration}' of {type_name}")
            high, low, name = field.groups()
            width = int(high) - int(low) + 1 if high is not None else 1
            fields.append((name, width))

        if sum(width for _, width in fields) != REGISTER_BITS:
            raise ParseError(f"{type_name} is not {REGISTER_BITS} bits wide")

        lsb = 0
        for name, width in reversed(fields):
            if not name.startswith("reserved"):
                add(expected, f"{prefix}_{name.upper()}_SHIFT", lsb, type_name)
                add(expected, f"{prefix}_{name.upper()}_MASK", ((1 << width) - 1) << lsb, type_name)
            lsb += width

    return expected


def parse_header(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    found = {}
    for line in text.splitlines():
        define = re.match(r"\s*#\s*define\s+(\w+)(.*)$", line)
        if not define:
            continue
        name, value = define.group(1), define.group(2).strip()
        if not value:
            continue  # include guard
        literal = re.fullmatch(r"\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uU]?[lL]{0,2}\s*\)?", value)
        if not literal:
            raise ParseError(f"cannot evaluate {name} '{value}'")
        add(found, name, int(literal.group(1), 0), "header")
    return found


def differences(package_text, header_text):
    expected = parse_package(package_text)
    found = parse_header(header_text)
    problems = []
    for name in sorted(expected.keys() - found.keys()):
        problems.append(f"missing in header: {name} = {expected[name]:#x}")
    for name in sorted(found.keys() - expected.keys()):
        problems.append(f"not in package: {name} = {found[name]:#x}")
    for name in sorted(expected.keys() & found.keys()):
        if expected[name] != found[name]:
            problems.append(f"{name}: package {expected[name]:#x}, header {found[name]:#x}")
    return problems, len(expected)


def self_test(package_text, header_text):
    # Each mutation must be caught, or a passing check would prove nothing.
    def first_define(pattern):
        match = re.search(pattern, header_text, re.M)
        if not match:
            raise ParseError(f"self-test found no line matching {pattern}")
        return match

    offset = first_define(r"^#define (PLT_\w+_ADDR) 0x([0-9A-F]+)u$")
    mask = first_define(r"^#define PLT_\w+_MASK .*\n")
    shift = first_define(r"^(#define PLT_\w+_SHIFT )(\d+)u$")
    reset = re.search(r"(localparam logic \[31:0\] \w+Reset = 32'h)([0-9A-F_]+);", package_text)
    field = re.search(r"logic \[6:0\] latency;", package_text)
    if not reset or not field:
        raise ParseError("self-test found nothing to mutate in the package")

    moved = f"#define {offset.group(1)} 0x{int(offset.group(2), 16) + 4:03X}u"
    header_cases = {
        "offset moved": header_text.replace(offset.group(0), moved, 1),
        "mask dropped": header_text.replace(mask.group(0), "", 1),
        "define added": header_text.replace("#endif", "#define PLT_SPARE 0x1u\n#endif", 1),
        "shift changed": header_text.replace(
            shift.group(0), f"{shift.group(1)}{int(shift.group(2)) + 1}u", 1),
    }
    package_cases = {
        "reset changed": package_text.replace(reset.group(0), reset.group(1) + "DEAD_BEEF;", 1),
        "field widened": package_text.replace(
            field.group(0), "logic [7:0] latency;", 1).replace("logic reserved0;", "", 1),
    }

    missed = []
    for label, mutated in header_cases.items():
        if mutated == header_text or not differences(package_text, mutated)[0]:
            missed.append(label)
    for label, mutated in package_cases.items():
        if mutated == package_text or not differences(mutated, header_text)[0]:
            missed.append(label)
    return missed


def main(argv):
    args = [arg for arg in argv[1:] if not arg.startswith("--")]
    if len(args) != 2:
        print(USAGE)
        return 2
    with open(args[0], encoding="utf-8") as handle:
        package_text = handle.read()
    with open(args[1], encoding="utf-8") as handle:
        header_text = handle.read()

    try:
        if "--self-test" in argv:
            missed = self_test(package_text, header_text)
            for label in missed:
                print(f"FAIL self-test: mutation '{label}' was not detected")
            if missed:
                return 1
            print("PASS header check self-test")
            return 0

        problems, count = differences(package_text, header_text)
    except ParseError as error:
        print(f"FAIL {error}")
        return 1

    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        return 1
    print(f"PASS header matches package ({count} defines)")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
