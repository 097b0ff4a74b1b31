#!/usr/bin/env python3
"""Copy the named RTL files to a fault directory and apply one fault from faults.txt."""
import os
import sys


def read_faults(path):
    faults = {}
    current = None
    for line in open(path):
        line = line.rstrip("\n")
        if line.startswith("fault "):
            name, file, prop, depth = line.split()[1:5]
            current = faults[name] = {"file": file, "prop": prop, "depth": depth}
        elif line.startswith("- ") and current:
            current["old"] = line[2:]
        elif line.startswith("+ ") and current:
            current["new"] = line[2:]
    return faults


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: plant_fault.py list | <name> <outdir> <rtl file>...")
    faults = read_faults(os.path.join(os.path.dirname(__file__), "faults.txt"))
    if sys.argv[1] == "list":
        for name, fault in faults.items():
            print(name, fault["prop"], fault["depth"], fault["file"])
        return
    name, outdir, files = sys.argv[1], sys.argv[2], sys.argv[3:]
    fault = faults[name]
    os.makedirs(outdir, exist_ok=True)
    for path in files:
        text = open(path).read()
        if path == fault["file"]:
            if text.count(fault["old"]) != 1:
                sys.exit(f"fault {name}: original text not found exactly once in {path}")
            text = text.replace(fault["old"], fault["new"])
        open(os.path.join(outdir, os.path.basename(path)), "w").write(text)


if __name__ == "__main__":
    main()
