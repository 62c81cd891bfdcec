"""Fixed list of one-line mutation operators.

Each operator is (name, pattern, replacement). The first occurrence of the
pattern in the line is replaced. The order of this list never changes, so a
table row can be rebuilt from its line and operator name.
"""

import re

OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=!])\s<\s(?!=)", " <= "),
    ("gt_to_ge", r"(?<![->=])\s>\s(?!=)", " >= "),
    ("plus_to_minus", r"\s\+\s", " - "),
    ("minus_to_plus", r"(?<=\w|\))\s-\s", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("bitand_to_bitor", r"\s&\s", " | "),
    ("bitor_to_bitand", r"\s\|\s", " & "),
    ("hold_update", r"^(\s*)(\w+)(\s*<=\s*)(.+);", r"\1\2\3\2;"),
]


def applicable(line):
    """Return the names of the operators that change this line."""
    names = []
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, line) and re.sub(pattern, replacement, line, count=1) != line:
            names.append(name)
    return names


def apply(line, name):
    """Apply one operator to a line."""
    for op_name, pattern, replacement in OPERATORS:
        if op_name == name:
            return re.sub(pattern, replacement, line, count=1)
    raise KeyError(name)
