#!/usr/bin/env python3
"""Merge identical modules of an RTLIL design written after read_slang."""

import argparse
import hashlib
import re
import sys

# read_slang --keep-hierarchy gives every instance a module of its own, named
# <definition>$<instance path>. We merge modules whose bodies are equal once
# their own automatic names and the names of their submodules are made
# canonical, so that synthesis maps every parameter set once.

AUTO_NAME = re.compile(r"\$[^\s\[\]{}]*")


def parse(lines):
    header = []
    modules = []
    pending = []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("module "):
                current = {"attrs": pending, "name": line.split()[1], "body": []}
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            elif modules or pending:
                raise ValueError(f"unexpected line between modules: {line.rstrip()}")
            else:
                header.append(line)
        elif line == "end\n":
            modules.append(current)
            current = None
        else:
            current["body"].append(line)
    if current is not None or pending:
        raise ValueError("file ends inside a module")
    return header, modules


def definition_of(name):
    return name.lstrip("\\").split("$", 1)[0]


def submodules(body, names):
    found = set()
    for line in body:
        words = line.split()
        if len(words) >= 3 and words[0] == "cell" and words[1] in names:
            found.add(words[1])
    return found


def canonical_body(body, rename):
    """Body text with automatic names numbered in order and child types renamed."""
    numbering = {}
    out = []
    for line in body:
        stripped = line.lstrip()
        if stripped.startswith("attribute \\hdlname"):
            continue
        words = line.split(" ")
        for index, word in enumerate(words):
            token = word.rstrip("\n")
            if not token:
                continue
            is_type = index > 0 and words[index - 1] == "cell"
            if is_type:
                if token in rename:
                    words[index] = rename[token] + word[len(token):]
                continue
            if token.startswith("$"):
                number = numbering.setdefault(token, f"$n{len(numbering)}")
                words[index] = number + word[len(token):]
            elif token.startswith('"$') and token.endswith('"'):
                number = numbering.setdefault(token[1:-1], f"$n{len(numbering)}")
                words[index] = '"' + number + '"' + word[len(token):]
        out.append(" ".join(words))
    return "".join(out)


def bottom_up(modules, names):
    children = {m["name"]: submodules(m["body"], names) for m in modules}
    order = []
    state = {}

    for root in sorted(children):
        stack = [(root, iter(sorted(children[root])))]
        if root in state:
            continue
        state[root] = "open"
        while stack:
            name, pending = stack[-1]
            child = next(pending, None)
            if child is None:
                stack.pop()
                state[name] = "done"
                order.append(name)
            elif child not in state:
                state[child] = "open"
                stack.append((child, iter(sorted(children[child]))))
            elif state[child] == "open":
                raise ValueError(f"module loop through {child}")
    return order


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    with open(args.source) as handle:
        header, modules = parse(handle.readlines())
    by_name = {m["name"]: m for m in modules}

    # Children first, so that a parent is keyed on the merged child names
    rename = {}
    keys = {}
    variants = {}
    kept = []
    for name in bottom_up(modules, set(by_name)):
        module = by_name[name]
        is_blackbox = any("\\blackbox" in line for line in module["attrs"])
        definition = definition_of(name)
        if is_blackbox:
            rename[name] = name
            kept.append(name)
            continue
        digest = hashlib.sha1(
            (definition + "\n" + canonical_body(module["body"], rename)).encode()
        ).hexdigest()
        if digest in keys:
            rename[name] = keys[digest]
            continue
        count = variants.get(definition, 0) + 1
        variants[definition] = count
        new_name = "\\" + definition + ("" if count == 1 else f"_v{count}")
        keys[digest] = new_name
        rename[name] = new_name
        kept.append(name)

    # Variant names must not collide with a definition of the same name
    new_names = [rename[name] for name in kept]
    if len(set(new_names)) != len(new_names):
        sys.exit("dedup: merged module names collide")

    with open(args.target, "w") as out:
        out.writelines(header)
        for name in kept:
            module = by_name[name]
            out.writelines(module["attrs"])
            out.write(f"module {rename[name]}\n")
            for line in module["body"]:
                words = line.split(" ")
                for index in range(1, len(words)):
                    token = words[index].rstrip("\n")
                    if words[index - 1] == "cell" and token in rename:
                        words[index] = rename[token] + words[index][len(token):]
                out.write(" ".join(words))
            out.write("end\n")

    with open(args.summary, "w") as out:
        out.write(f"elaborated modules {len(modules)}\n")
        out.write(f"unique modules {len(kept)}\n")
        for definition in sorted(variants):
            out.write(f"definition {definition} {variants[definition]}\n")
    print(f"dedup: {len(modules)} elaborated modules, {len(kept)} unique")


if __name__ == "__main__":
    main()
