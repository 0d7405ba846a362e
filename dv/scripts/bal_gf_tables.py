#!/usr/bin/env python3
"""Print the GF(64) log and antilog tables of the encoder package."""

import sys

POLY = 0b1000011


def antilog():
    table = []
    value = 1
    for _ in range(63):
        table.append(value)
        value <<= 1
        if value & 0x40:
            value ^= POLY
    return table + [1]


def log():
    table = [0] * 64
    for exponent, value in enumerate(antilog()[:63]):
        table[value] = exponent
    return table


def block(table):
    # Entry 63 first, as a packed array literal is written
    return "".join(f"      6'd{entry}{',' if index else ''}\n" for index, entry in reversed(list(enumerate(table))))


def main():
    text = "    table_log = {\n" + block(log()) + "    };\n" + "@@\n" + "    table_alog = {\n" + block(antilog()) + "    };\n"
    if len(sys.argv) > 1:
        source = open(sys.argv[1]).read()
        for part in text.split("@@\n"):
            if part not in source:
                print("gf tables: package differs from the generator")
                return 1
        print("gf tables: package matches the generator")
        return 0
    sys.stdout.write(text.replace("@@\n", "\n"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
