#!/usr/bin/env python3
# Merge identical module copies in RTLIL

import hashlib
import re
import sys

USAGE = "usage: share_modules.py <in.rtlil> <out.rtlil>"


def read_rtlil(path):
    header = []
    modules = {}
    order = []
    pending = []
    name = None
    body = []
    with open(path) as source:
        for line in source:
            if name is None:
                if line.startswith("module "):
                    name = line.split()[1]
                    body = pending + [line]
                    pending = []
                elif line.startswith("attribute "):
                    pending.append(line)
                else:
                    header.append(line)
            else:
                body.append(line)
                if line == "end\n":
                    modules[name] = body
                    order.append(name)
                    name = None
    return header, modules, order


def base_name(name):
    return name.split("$", 1)[0]


def normalize(body, modules):
    # Source locations and the numbering of internal names differ between copies
    internal = {}
    children = []
    digest = hashlib.sha1()
    for line in body:
        stripped = line.strip()
        if stripped.startswith("attribute \\src ") or stripped.startswith("module "):
            continue
        if stripped.startswith("attribute "):
            digest.update(line.encode())
            continue
        tokens = stripped.split()
        if tokens and tokens[0] == "cell" and tokens[1] in modules:
            children.append(tokens[1])
            tokens[1] = "@child"
        start = 2 if tokens and tokens[0] == "cell" else 0
        for index in range(start, len(tokens)):
            token = tokens[index]
            if token.startswith("$"):
                tokens[index] = internal.setdefault(token, "$%d" % len(internal))
            elif token.startswith('"$') and token.endswith('"'):
                tokens[index] = '"%s"' % internal.setdefault(token[1:-1], "$%d" % len(internal))
        digest.update((" ".join(tokens) + "\n").encode())
    return digest.hexdigest(), children


def main():
    if len(sys.argv) != 3:
        sys.exit(USAGE)
    header, modules, order = read_rtlil(sys.argv[1])
    print("share_modules: %d modules read" % len(order))

    # Digest each body once
    digests = {}
    children = {}
    for name in order:
        digests[name], children[name] = normalize(modules[name], modules)

    # Merge from the leaves up
    # A parent can only match once its children have been merged, so repeat until nothing changes.
    canonical = {name: name for name in order}
    for step in range(1, 64):
        first = {}
        merged = {}
        for name in order:
            key = (base_name(name), digests[name], tuple(canonical[c] for c in children[name]))
            merged[name] = first.setdefault(key, name)
        if merged == canonical:
            break
        canonical = merged
        print("share_modules: step %d, %d distinct modules" % (step, len(set(merged.values()))))

    # Write the first copy of each module, pointing at first copies
    cell_line = re.compile(r"^(\s*cell )(\S+)( .*)$", re.S)
    with open(sys.argv[2], "w") as sink:
        sink.writelines(header)
        for name in order:
            if canonical[name] != name:
                continue
            for line in modules[name]:
                match = cell_line.match(line)
                if match and match.group(2) in canonical:
                    line = match.group(1) + canonical[match.group(2)] + match.group(3)
                sink.write(line)

    # Report the copies of each kept module
    copies = {}
    for name in order:
        copies.setdefault(canonical[name], 0)
        copies[canonical[name]] += 1
    shared = sorted((count, name) for name, count in copies.items() if count > 1)
    for count, name in reversed(shared):
        print("share_modules: %4d copies of %s" % (count, name))
    print("share_modules: %d modules written" % len(copies))


if __name__ == "__main__":
    main()
