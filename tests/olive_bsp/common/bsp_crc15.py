#!/usr/bin/env python3
"""CAN CRC-15 and bit stuffing of olive_bsp, written from the specification alone: polynomial
0x4599, initial value 0, over the destuffed bits from SOF to the end of the data field. Prints the
worked-example table of the specification (--table) or checks it (--check, the default)."""
import re
import sys

POLY = 0x4599
CRC_W = 15
STUFF_WIDTH = 5
SPEC = "doc/olive_bsp.rst"

# (label, identifier, extended, remote, dlc, data bytes)
EXAMPLES = [
    ("base data", 0x123, False, False, 2, [0x11, 0x22]),
    ("base data, all zero", 0x000, False, False, 1, [0x00]),
    ("extended remote", 0x1ABCDE01, True, True, 3, []),
    ("extended data", 0x0CF00400, True, False, 8, [0xFF, 0x7D, 0x7D, 0x00, 0xFF, 0xFF, 0xFF, 0xFF]),
]


def bits_of(value, width):
    return [(value >> shift) & 1 for shift in range(width - 1, -1, -1)]


def frame_bits(identifier, extended, remote, dlc, data):
    """Destuffed bits from SOF to the end of the data field."""
    bits = [0]
    if extended:
        bits += bits_of(identifier >> 18, 11) + [1, 1] + bits_of(identifier & 0x3FFFF, 18)
        bits += [1 if remote else 0, 0, 0]
    else:
        bits += bits_of(identifier, 11) + [1 if remote else 0, 0, 0]
    bits += bits_of(dlc, 4)
    for byte in ([] if remote else data[:min(dlc, 8)]):
        bits += bits_of(byte, 8)
    return bits


def crc15(bits):
    crc = 0
    for bit in bits:
        feedback = bit ^ (crc >> (CRC_W - 1))
        crc = (crc << 1) & ((1 << CRC_W) - 1)
        if feedback:
            crc ^= POLY
    return crc


def stuff(bits):
    """Stuffed stream; a stuff bit after five equal bits, itself counting in the next run."""
    out, run_value, run_length = [], None, 0
    for bit in bits:
        out.append(bit)
        run_length = run_length + 1 if bit == run_value else 1
        run_value = bit
        if run_length == STUFF_WIDTH:
            out.append(1 - bit)
            run_value, run_length = 1 - bit, 1
    return out


def rows():
    result = []
    for label, identifier, extended, remote, dlc, data in EXAMPLES:
        bits = frame_bits(identifier, extended, remote, dlc, data)
        crc = crc15(bits)
        stuffed = stuff(bits + bits_of(crc, CRC_W))
        check = crc15(bits + bits_of(crc, CRC_W))
        id_text = ("%08X" if extended else "%03X") % identifier
        data_text = " ".join("%02X" % byte for byte in data) if data else "none"
        result.append((label, id_text, dlc, data_text, "".join(map(str, bits)), "%04X" % crc,
                       len(stuffed) - len(bits) - CRC_W, "".join(map(str, stuffed)), check))
    return result


def table():
    for label, id_text, dlc, data_text, bits, crc, stuff_count, stuffed, check in rows():
        print("* %s: ID ``%s``, DLC %d, data ``%s``" % (label, id_text, dlc, data_text))
        print("  SOF to data ``%s``" % bits)
        print("  CRC ``%s``, %d stuff bits, remainder after the CRC bits %d" %
              (crc, stuff_count, check))
        print("  stuffed SOF to CRC ``%s``" % stuffed)


def check(path):
    with open(path, encoding="utf-8") as spec:
        text = spec.read()
    found = re.findall(r"SOF to data ``([01]+)``\n\s+CRC ``([0-9A-F]{4})``, (\d+) stuff bits, "
                       r"remainder after the CRC bits (\d+)\n\s+stuffed SOF to CRC ``([01]+)``", text)
    expected = [(r[4], r[5], str(r[6]), str(r[8]), r[7]) for r in rows()]
    if len(found) != len(expected):
        print("FAIL: %d worked examples found in %s, %d expected" % (len(found), path, len(expected)))
        return 1
    failures = 0
    for got, want in zip(found, expected):
        if tuple(got) != want:
            print("FAIL: worked example\n  spec  %s\n  model %s" % (got, want))
            failures += 1
    print("RESULT bsp_crc15 cases=%d errors=%d" % (len(expected), failures))
    return failures


if __name__ == "__main__":
    if len(sys.argv) > 1 and sys.argv[1] == "--table":
        table()
    else:
        sys.exit(1 if check(sys.argv[2] if len(sys.argv) > 2 else SPEC) else 0)
