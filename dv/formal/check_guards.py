#!/usr/bin/env python3
"""Fail when a block that the proofs leave out (`ifndef SDL_FORMAL) holds design logic.

Such a block may hold assertions, covers and assumptions, and declarations and assignments
of signals that are declared inside the block itself. Anything else, such as an assignment
to a signal of the module or an instance, would drop out of the proofs unnoticed.
"""
import re
import sys

KEYWORDS = {
    "logic", "bit", "int", "integer", "localparam", "genvar", "for", "if", "else", "begin",
    "end", "always_ff", "always_comb", "always", "assign", "posedge", "negedge", "or",
    "unsigned", "signed", "automatic", "return", "case", "endcase", "default",
}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return re.sub(r'"(\\.|[^"\\])*"', '""', text)


def skip_parens(text, start):
    """Index just past the parenthesis group that opens at or after start."""
    i = text.index("(", start)
    depth = 0
    while i < len(text):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i + 1
        i += 1
    raise ValueError("unbalanced parentheses")


def remove_groups(text, pattern, with_tail):
    """Remove each match of pattern with its parenthesis group, and with its action and
    else branch up to the closing semicolon when with_tail is set."""
    out = []
    pos = 0
    for match in re.finditer(pattern, text):
        if match.start() < pos:
            continue
        out.append(text[pos:match.start()])
        end = skip_parens(text, match.end() - 1 if text[match.end() - 1] == "(" else match.end())
        if with_tail:
            end = text.index(";", end) + 1
            rest = re.match(r"\s*else\b", text[end:])
            if rest:
                end = text.index(";", end + rest.end()) + 1
        pos = end
        out.append(" ")
    out.append(text[pos:])
    return "".join(out)


def guarded_blocks(lines):
    blocks = []
    i = 0
    while i < len(lines):
        if lines[i].strip() == "`ifndef SDL_FORMAL":
            depth = 0
            for j in range(i, len(lines)):
                word = lines[j].strip().split()[:1]
                if word and word[0] in ("`ifdef", "`ifndef"):
                    depth += 1
                elif word and word[0] == "`endif":
                    depth -= 1
                    if depth == 0:
                        break
            blocks.append((i + 1, "\n".join(lines[i + 1:j])))
            i = j
        i += 1
    return blocks


def check_block(text):
    text = strip_comments(text)
    # functions are local by construction
    text = re.sub(r"\bfunction\b.*?\bendfunction\b", " ", text, flags=re.S)
    # assertions, assumptions and covers, immediate or concurrent, with their labels
    text = re.sub(r"\b\w+\s*:\s*(?=(assert|assume|cover)\b)", " ", text)
    text = remove_groups(text, r"\b(assert|assume|cover)\s*(property\s*)?\(", True)
    declared = set()
    for decl in re.finditer(r"\b(logic|bit|int|integer|genvar|localparam)\b([^;]*);", text):
        body = re.sub(r"\[[^\]]*\]", " ", decl.group(2))
        for part in body.split(","):
            names = re.findall(r"[A-Za-z_]\w*", part.split("=")[0])
            if names:
                declared.add(names[-1])
    problems = []
    for inst in re.finditer(r"^\s*([A-Za-z_]\w*)", text, flags=re.M):
        word = inst.group(1)
        rest = inst.end(1)
        if re.match(r"\s*#", text[rest:]):
            rest = skip_parens(text, rest)
        if word not in KEYWORDS and re.match(r"\s*[A-Za-z_]\w*\s*\(", text[rest:]):
            problems.append("instance of " + word)
    # conditions and event controls, so that a comparison is not taken for an assignment
    body = remove_groups(text, r"\b(if|for|case)\s*\(|@\s*\(", False)
    targets = re.findall(r"\bassign\s+([A-Za-z_]\w*)", body)
    targets += re.findall(r"([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)*(?:\.\w+\s*)*<?=(?!=)", body)
    for target in sorted(set(targets)):
        if target not in declared and target not in KEYWORDS:
            problems.append("assignment to " + target)
    return problems


def main(paths):
    failed = False
    for path in paths:
        with open(path) as handle:
            lines = handle.read().split("\n")
        for line, block in guarded_blocks(lines):
            for problem in check_block(block):
                print(f"{path}:{line}: SDL_FORMAL block holds design logic: {problem}")
                failed = True
    if failed:
        sys.exit(1)
    print(f"formal guards: {len(paths)} files checked")


if __name__ == "__main__":
    main(sys.argv[1:])
