import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"


def place(texts, drawn, number):
    # A line whose text occurs more than once is told apart by its three
    # neighbours on either side, as they stood when the row was drawn.
    if number > len(drawn):
        return number

    # Lines are compared with their spacing folded, so that a reformat of
    # the file keeps its rows.
    texts = [" ".join(text.split()) for text in texts]
    drawn = [" ".join(text.split()) for text in drawn]

    def score(line):
        return sum(1 for step in range(-3, 4)
                   if 0 <= line - 1 + step < len(texts) and 0 <= number - 1 + step < len(drawn)
                   and texts[line - 1 + step] == drawn[number - 1 + step])

    lines = [index + 1 for index, text in enumerate(texts) if text == drawn[number - 1]]
    best = max((score(line) for line in lines), default=0)
    lines = [line for line in lines if score(line) == best]
    return lines[0] if len(lines) == 1 else None


def drawn_text(ident, path):
    # The file in the commit that added the row
    commits = subprocess.run(["git", "log", "--reverse", "--format=%H", "-G", "^%s\t" % ident,
                              "--", TABLE], capture_output=True, text=True).stdout.split()
    if not commits:
        return None
    shown = subprocess.run(["git", "show", "%s:%s" % (commits[0], path)], capture_output=True,
                           text=True)
    return shown.stdout.splitlines() if shown.returncode == 0 else None


# HELD LINES
# File and current line of every row whose line is still found
def main():
    for text in open(TABLE).read().splitlines():
        fields = text.split("\t")
        if len(fields) < 4 or not re.match(r"m[0-9]+$", fields[0]):
            continue
        ident, path, number = fields[0], fields[2], int(fields[3])
        try:
            texts = open(path).read().splitlines()
        except OSError:
            continue
        drawn = drawn_text(ident, path)
        line = number if drawn is None else place(texts, drawn, number)
        if line is not None:
            print("%s\t%d" % (path, line))


if __name__ == "__main__":
    sys.exit(main())
