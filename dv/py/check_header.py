#!/usr/bin/env python3
# ============================================================================
# check_header.py : compare RTL register constants with the C header
# ============================================================================

import argparse
import ast
import operator
import re
import sys

# Every localparam in these groups must be defined alike in the C header
GROUPS = ("REG", "RR", "RC", "RS", "SR", "IRQ", "ST", "ERR")
GROUP_NAME = re.compile(r"\bMS_(?:%s)_\w+" % "|".join(GROUPS))

LOCALPARAM = re.compile(
    r"^localparam\s+(?:(?:integer|signed)\s+)?(?:\[[^\]]*\]\s*)?"
    r"(?P<name>[A-Za-z_]\w*)\s*=\s*(?P<value>[^,]+)$"
)
VERILOG_LITERAL = re.compile(r"(?:\d+)?'[sS]?(?P<base>[bodhBODH])(?P<digits>[0-9a-fA-F_]+)")
C_DEFINE = re.compile(r"^\s*#\s*define\s+(?P<name>MS_\w+)\s+(?P<value>.+?)\s*$")
C_INTEGER = re.compile(r"^\(?\s*(?P<number>0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?$")

BASES = {"b": 2, "o": 8, "d": 10, "h": 16}
OPERATORS = {ast.Add: operator.add, ast.Sub: operator.sub, ast.Mult: operator.mul}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(expression):
    """Value of a sum or product of Verilog integer literals, or None."""

    def literal(match):
        digits = match.group("digits").replace("_", "")
        return str(int(digits, BASES[match.group("base").lower()]))

    text = VERILOG_LITERAL.sub(literal, expression).replace("_", "")

    def walk(node):
        if isinstance(node, ast.Constant) and type(node.value) is int:
            return node.value
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        raise ValueError(expression)

    try:
        return walk(ast.parse(text.strip(), mode="eval").body)
    except (SyntaxError, ValueError):
        return None


def read_localparams(path):
    """All localparam values, and the problems in the checked groups."""
    values = {}
    problems = []
    for statement in strip_comments(open(path).read()).split(";"):
        statement = " ".join(statement.split())
        if not statement.startswith("localparam"):
            if GROUP_NAME.search(statement):
                problems.append("unparsed: %s" % statement)
            continue
        match = LOCALPARAM.match(statement)
        value = evaluate(match.group("value")) if match else None
        if value is None:
            if GROUP_NAME.search(statement):
                problems.append("unparsed: %s" % statement)
            continue
        values[match.group("name")] = value
    return values, problems


def read_defines(path):
    """All MS_ defines with an integer value, and the unparsed group defines."""
    values = {}
    problems = []
    for line in strip_comments(open(path).read()).splitlines():
        match = C_DEFINE.match(line)
        if not match:
            if GROUP_NAME.search(line):
                problems.append("unparsed: %s" % line.strip())
            continue
        number = C_INTEGER.match(match.group("value"))
        if not number:
            if GROUP_NAME.match(match.group("name")):
                problems.append("unparsed: %s" % line.strip())
            continue
        values[match.group("name")] = int(number.group("number"), 0)
    return values, problems


def main():
    parser = argparse.ArgumentParser(description="Compare ms_defs.vh with ms_regs.h.")
    parser.add_argument("defs", help="RTL include file with the localparams")
    parser.add_argument("header", help="C register header")
    args = parser.parse_args()

    try:
        rtl, rtl_problems = read_localparams(args.defs)
        header, header_problems = read_defines(args.header)
    except OSError as error:
        print("check_header: %s" % error)
        return 1

    problems = ["%s: %s" % (args.defs, text) for text in rtl_problems]
    problems += ["%s: %s" % (args.header, text) for text in header_problems]

    checked = sorted(name for name in rtl if GROUP_NAME.fullmatch(name))
    for name in checked:
        if name not in header:
            problems.append("%s is missing from %s" % (name, args.header))
        elif header[name] != rtl[name]:
            problems.append("%s is %d in RTL and %d in C" % (name, rtl[name], header[name]))

    for name, value in sorted(header.items()):
        if name in rtl:
            if name not in checked and value != rtl[name]:
                problems.append("%s is %d in RTL and %d in C" % (name, rtl[name], value))
        elif GROUP_NAME.fullmatch(name):
            problems.append("%s is defined in C but not in RTL" % name)

    if not checked:
        problems.append("no register constants found in %s" % args.defs)

    for text in problems:
        print("check_header: %s" % text)
    print("check_header: %d constants compared, %d problems" % (len(checked), len(problems)))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
