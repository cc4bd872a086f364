"""Mutant table rows and how one row is applied to a file's lines."""
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def load(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def mutate(lines, row):
    """Mutate the drawn line in place and return its index, or None if its old text is gone.

    The line is followed to the nearest copy of its old text when edits above it have moved it.
    """
    drawn = int(row["line"]) - 1
    matches = [n for n, text in enumerate(lines) if row["old"] in text]
    if not matches:
        return None
    number = min(matches, key=lambda n: abs(n - drawn))
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    return number
