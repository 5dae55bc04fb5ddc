"""Verdict file of a check"""
import os
import re
from pathlib import Path

FILE = "verdict.txt"


# signs of a label that change its meaning, spelled out in its check name
SIGNS = {"'": " prime ", "+": " plus ", "%": " percent "}


def slug(text):
    """Check name from a label: words in lower case joined by underscores"""
    for sign, word in SIGNS.items():
        text = text.replace(sign, word)
    return re.sub(r"[^a-z0-9]+", "_", text.lower()).strip("_")


class Verdict:
    """Named checks that missed and failures that have no name"""

    def __init__(self):
        self.missed = []
        self.unnamed = []

    def miss(self, name):
        if not re.fullmatch(r"[\w.:-]+", name):
            self.fail(f"check name '{name}' is not one word")
        elif name not in self.missed:
            self.missed.append(name)

    def fail(self, text):
        self.unnamed.append(" ".join(str(text).split()) or "failure without text")

    def count(self):
        return len(self.missed) + len(self.unnamed)

    # Write through a temporary file, so that a check that stops early
    # leaves no verdict rather than part of one.
    def write(self, folder):
        lines = [f"missed {name}" for name in self.missed] + [f"unnamed {text}" for text in self.unnamed]
        path = Path(folder) / FILE
        temporary = path.with_name(FILE + ".part")
        temporary.write_text("".join(line + "\n" for line in lines) + f"end {len(lines)}\n")
        os.replace(temporary, path)
        print(f"verdict: {len(self.missed)} named checks missed, {len(self.unnamed)} failures without a name")
