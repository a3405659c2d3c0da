"""Fixed operator list for mutants: lists the lines a kind applies to, or mutates one line."""
import re
import sys

CONTROL = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r"^(\s*(?:end else )?if \()(.*)(\)\s*begin\s*)$", r"\1!(\2)\3"),
]
DATA = [
    (r"(?<![+=])\+(?![+=:])", "-"),
    (r"(?<![-=])-(?![-=>:])", "+"),
    (r">>>", ">>"),
    (r"<<<", "<<"),
    (r"(?<![*/])\*(?![*/])", "&"),
]
SKIP = re.compile(r"^\s*(always|for \(|//|/\*|`|localparam|parameter|input|output|wire|reg|integer|genvar|assert|\$)")


def masked(text):
    """Blanks index expressions and replication counts so that widths are never mutated."""
    out, depth, paren = [], 0, 0
    for pos, ch in enumerate(text):
        if ch == "[":
            depth += 1
        if ch == "(" and (paren or text[max(0, pos - 1)] == "{"):
            paren += 1
        out.append(" " if depth or paren else ch)
        if ch == "]" and depth:
            depth -= 1
        if ch == ")" and paren:
            paren -= 1
    return "".join(out).split("//")[0]


def mutate(kind, text):
    if SKIP.match(text):
        return None
    view = masked(text)
    for pattern, repl in CONTROL if kind == "control" else DATA:
        match = re.search(pattern, view)
        if match:
            start, end = match.span()
            new = text[:start] + re.sub(pattern, repl, text[start:end], count=1) + text[end:]
            if pattern.startswith("^"):
                new = re.sub(pattern, repl, text, count=1)
            if new != text:
                return new
    return None


if __name__ == "__main__":
    if sys.argv[1] == "--candidates":
        kind = sys.argv[2]
        for path in sys.argv[3:]:
            for number, line in enumerate(open(path).read().split("\n"), 1):
                if mutate(kind, line) is not None:
                    print(f"{path}:{number}:{line}")
    else:
        new = mutate(sys.argv[1], sys.argv[2])
        if new is None:
            raise SystemExit(f"no operator applies to: {sys.argv[2]}")
        print(new)
