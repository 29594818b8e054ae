#!/usr/bin/env python3
"""Check that the model functions (ref_*) of a disassembled program hold no multiply, divide or
FP instruction and call nothing outside themselves."""

import re
import sys

FORBIDDEN = re.compile(r"^(mul|div|rem|f[a-z])")
CALL = re.compile(r"<([^>+]+)(\+0x[0-9a-f]+)?>$")


def main():
    function = None
    functions = set()
    bad = []
    with open(sys.argv[1], encoding="ascii", errors="replace") as listing:
        for line in listing:
            header = re.match(r"^[0-9a-f]+ <(.+)>:$", line)
            if header:
                function = header.group(1)
                if function.startswith("ref_"):
                    functions.add(function)
                continue
            fields = line.split("\t")
            if function is None or not function.startswith("ref_") or len(fields) < 3:
                continue
            mnemonic = fields[2].strip()
            if FORBIDDEN.match(mnemonic):
                bad.append(f"{function}: {mnemonic} {fields[3].strip() if len(fields) > 3 else ''}")
            target = CALL.search(line.strip())
            if mnemonic in ("jal", "jalr", "call", "tail", "j") and target and not target.group(1).startswith("ref_"):
                bad.append(f"{function}: calls {target.group(1)}")
    for item in bad:
        print("FAIL model instruction: " + item)
    if not functions:
        print("FAIL: no model function found")
        return 1
    print(f"model check: {len(functions)} model functions without multiply, divide or FP instructions")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
