#!/usr/bin/env python3
"""List mutable lines of a unit: file, line, class, old text, new text (tab separated)."""
import re
import sys
from pathlib import Path

# fault operators, tried in this order on a line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    ("<=", "<"), (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + 1", " - 1"), (" - 1", " + 1"),
    ("(!", "("), (" & ", " | "), (" | ", " & "),
]
SKIP = re.compile(r"^\s*(//|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|"
                  r"for\s*\(|import\b|`|end|begin|module\b|function\b)")
CONTROL = re.compile(r"valid|ready|state|count|ptr|credit|full|empty|grant|busy|pending|"
                     r"\bif\b|case|enable|load|push|pop|stall|hold")
NBA = re.compile(r"(^\s*|\)\s*|\belse\s+)[\w\[\]\.:'+-]+\s*<=")
# checks for simulation and the proofs, and their shadow state
CHECKS = re.compile(r"^\s*`(ifndef SYNTHESIS|ifdef FORMAL|ifdef \w+_SHADOW)\b")


def lines_of(path):
    in_assert = 0
    for number, text in enumerate(Path(path).read_text().split("\n"), 1):
        if CHECKS.match(text):
            in_assert += 1
        if in_assert:
            if "`endif" in text:
                in_assert -= 1
            continue
        yield number, text


def mutate(text):
    code = text.split("//")[0]
    head, body = "", code
    match = NBA.search(code)
    if match:
        head, body = code[:match.end()], code[match.end():]
    for old, new in OPERATORS:
        if old in body:
            return head + body.replace(old, new, 1) + text[len(code):]
    return None


for unit in sys.argv[1:]:
    for path in sorted(Path("rtl", unit).glob("*.sv")):
        for number, text in lines_of(path):
            if SKIP.match(text) or "assert" in text or "$" in text:
                continue
            new = mutate(text)
            if new is None or new == text:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            print(f"{path}\t{number}\t{kind}\t{text}\t{new}")
