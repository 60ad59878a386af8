#!/usr/bin/env python3
"""Flatten a nested Verilog file list for synthesis."""

import argparse
import os
import sys


def expand(list_path, base, root, sources, parameters):
    with open(list_path, encoding="utf-8") as handle:
        words = handle.read().split()

    index = 0
    while index < len(words):
        word = words[index]
        index += 1

        # Follow nested lists, -F relative to the list and -f to the root
        if word in ("-f", "-F"):
            if index >= len(words):
                sys.exit(f"flist: {list_path} ends after {word}")
            nested = words[index]
            index += 1
            nested_base = base if word == "-F" else root
            nested_path = os.path.normpath(os.path.join(nested_base, nested))
            nested_dir = os.path.dirname(nested_path)
            expand(nested_path, nested_dir if word == "-F" else root, root, sources, parameters)
        elif word.startswith("-G"):
            name, _, value = word[2:].partition("=")
            parameters[name] = value
        elif word.startswith("-") or word.startswith("+"):
            sys.exit(f"flist: {list_path} has option {word}, which synthesis does not take")
        else:
            path = os.path.normpath(os.path.join(base, word))
            if not os.path.isfile(path):
                sys.exit(f"flist: {list_path} names {word}, which does not exist")
            if path not in sources:
                sources.append(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("list", help="top file list, relative to the root")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--extra", nargs="*", default=[], help="sources appended after the list")
    parser.add_argument("--params", help="write -G parameters here as NAME VALUE lines")
    arguments = parser.parse_args()

    root = os.path.abspath(arguments.root)
    sources = []
    parameters = {}
    expand(os.path.join(root, arguments.list), root, root, sources, parameters)

    # Append wrappers and other sources named on the command line
    for extra in arguments.extra:
        path = os.path.abspath(extra)
        if not os.path.isfile(path):
            sys.exit(f"flist: {extra} does not exist")
        if path not in sources:
            sources.append(path)

    for path in sources:
        print(path)

    if arguments.params:
        with open(arguments.params, "w", encoding="utf-8") as handle:
            for name, value in parameters.items():
                handle.write(f"{name} {value}\n")


if __name__ == "__main__":
    main()
