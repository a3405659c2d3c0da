"""Fixed operator list for mutants: lists the lines a kind applies to, or mutates one line."""
import os
import re
import subprocess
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


def changed_lines(path, since):
    """Lines of path added or changed since a revision, from git's hunk headers."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ [^+]*\+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


if __name__ == "__main__":
    if sys.argv[1] == "--candidates":
        kind = sys.argv[2]
        since = os.environ.get("SINCE")
        for path in sys.argv[3:]:
            keep = changed_lines(path, since) if since else None
            for number, line in enumerate(open(path).read().split("\n"), 1):
                if keep is not None and number not in keep:
                    continue
                if mutate(kind, line) is not None:
                    print(f"{path}:{number}:{line}")
    else:
        new = mutate(sys.argv[1], sys.argv[2])
        if new is None:
            raise SystemExit(f"no operator applies to: {sys.argv[2]}")
        print(new)
