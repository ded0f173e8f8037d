#!/usr/bin/env python3
"""Mutation operators for the mutant table.

candidates FILE...   print one row per line that an operator applies to:
                     file, line number, class (control or data), operators, text
apply OPERATOR       read one line of text on stdin and print it with the fault planted
"""

import re
import sys

# Fixed operator list, in the order they are tried
OPERATORS = [
    "invert_condition",
    "eq_to_ne",
    "ne_to_eq",
    "and_to_or",
    "or_to_and",
    "drop_term",
    "drop_not",
    "bitand_to_bitor",
    "bitor_to_bitand",
    "plus_to_minus",
    "minus_to_plus",
    "swap_const",
    "lt_to_le",
    "gt_to_ge",
    "ge_to_gt",
]

SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|import\b|module\b|endmodule\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|typedef\b|logic\b|cha_\w+_[te]\b|end\b|begin\b|"
    r"else\s*(begin)?\s*$|default:\s*;|assert\b|a_\w+\s*:|\.\w+\s*\(|\)|\);|"
    r"for\s*\(|genvar\b|generate\b|endgenerate\b|function\b|endfunction\b|return\b|"
    r"case\b|unique\b|endcase\b|always)"
)
CONTROL_NAME = re.compile(
    r"(valid|ready|fire|state|enable|_en\b|grant|busy|full|empty|done|stall|hold|"
    r"pending|wait|lock|hit|miss|push|pop|ack|req|active|start|park|wake|free)"
)


def balanced(text):
    """Return the index just past the parenthesis that closes text[0]."""
    depth = 0
    for index, char in enumerate(text):
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return -1


def code_part(line):
    return line.split("//", 1)[0]


def classify(line):
    """Control: conditions, handshakes, state and enables. Data: everything else."""
    code = code_part(line)
    if re.search(r"\bif\s*\(|\?|\bcase\s*\(", code):
        return "control"
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", code)
    target = code[:match.start()] if match else ""
    value = code[match.end():] if match else code
    if re.search(r"&&|\|\||==|!=|<|>|!", value):
        return "control"
    if CONTROL_NAME.search(target):
        return "control"
    return "data"


def apply(line, operator):
    """Return the line with the fault planted, or None if the operator does not apply."""
    code = code_part(line)
    comment = line[len(code):]

    def once(pattern, replacement):
        new, count = re.subn(pattern, replacement, code, count=1)
        return new + comment if count else None

    if operator == "invert_condition":
        match = re.search(r"\bif\s*\(", code)
        if not match:
            return None
        start = match.end() - 1
        end = balanced(code[start:])
        if end < 0:
            return None
        inner = code[start + 1:start + end - 1]
        return code[:start] + "(!(" + inner + "))" + code[start + end:] + comment
    if operator == "eq_to_ne":
        return once(r" == ", " != ")
    if operator == "ne_to_eq":
        return once(r" != ", " == ")
    if operator == "and_to_or":
        return once(r" && ", " || ")
    if operator == "or_to_and":
        return once(r" \|\| ", " && ")
    if operator == "drop_term":
        # Remove the last "&& term" of the line, up to a closing parenthesis or the end
        positions = [m.start() for m in re.finditer(r" && ", code)]
        if not positions or code.count("(") != code.count(")"):
            return None
        start = positions[-1]
        depth = 0
        end = len(code)
        for index in range(start + 4, len(code)):
            char = code[index]
            if char == "(":
                depth += 1
            elif char == ")":
                if depth == 0:
                    end = index
                    break
                depth -= 1
            elif char in ";?:" and depth == 0:
                end = index
                break
        return code[:start] + code[end:] + comment
    if operator == "drop_not":
        return once(r"!(?!=)", "")
    if operator == "bitand_to_bitor":
        return once(r"(?<=[\w)\]]) & (?=[\w(~!{])", " | ")
    if operator == "bitor_to_bitand":
        return once(r"(?<=[\w)\]]) \| (?=[\w(~!{])", " & ")
    if operator == "plus_to_minus":
        return once(r"(?<=[\w)\]]) \+ ", " - ")
    if operator == "minus_to_plus":
        return once(r"(?<=[\w)\]]) - ", " + ")
    if operator == "swap_const":
        match = re.search(r"1'b[01]", code)
        if not match:
            return None
        swapped = "1'b0" if match.group(0) == "1'b1" else "1'b1"
        return code[:match.start()] + swapped + code[match.end():] + comment
    if operator == "lt_to_le":
        return once(r"(?<=[\w)\]]) < (?!=)", " <= ")
    if operator == "gt_to_ge":
        return once(r"(?<=[\w)\]]) > (?!=)", " >= ")
    if operator == "ge_to_gt":
        return once(r" >= ", " > ")
    raise ValueError("unknown operator " + operator)


def candidates(paths):
    for path in paths:
        with open(path) as handle:
            for number, raw in enumerate(handle, start=1):
                line = raw.rstrip("\n")
                if not line.strip() or SKIP.match(line) or "\t" in line:
                    continue
                # Reset branches and simulation-only lines make no useful fault
                if "rst_n" in line or "$" in code_part(line):
                    continue
                usable = [op for op in OPERATORS if apply(line, op) not in (None, line)]
                if usable:
                    print("\t".join([path, str(number), classify(line), ",".join(usable), line]))


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "candidates":
        candidates(sys.argv[2:])
    elif len(sys.argv) == 3 and sys.argv[1] == "apply":
        line = sys.stdin.read().rstrip("\n")
        new = apply(line, sys.argv[2])
        if new is None:
            sys.exit("operator " + sys.argv[2] + " does not apply")
        print(new)
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main()
