#!/usr/bin/env python3
"""SPI frame CRC-8 of olive_sync, written from the specification alone: polynomial 0x07, initial
value 0xFF, MSB first, no reflection, no final XOR; write frames CMD, LEN, D0 .. D(LEN-1), CRC and
their drop rules. Checks the worked examples of the specification and writes the test vectors
that the SystemVerilog benches read."""
import random
import re
import sys

POLY = 0x07
INIT = 0xFF
SPEC = "doc/olive_sync.rst"
VECTORS = "tests/cases/olive_sync/spi_crc_vectors.txt"
REGENERATE = "python3 tests/olive_sync/common/spi_crc8.py --write " + VECTORS
VECTOR_SEED = 825
RANDOM_VECTORS = 300
MAX_VECTOR_BYTES = 12
FRAME_SEED = 11898
RANDOM_FRAMES = 40
MAX_BYTES = 8  # SPI_MAX_BYTES of the frame verdicts
MAX_FRAME_BYTES = 16  # the longest frame the bench's master clocks out
WRITE_BIT = 0x80


def crc8(data, crc=INIT):
    for byte in data:
        for bit_index in range(7, -1, -1):
            feedback = ((crc >> 7) ^ (byte >> bit_index)) & 1
            crc = (crc << 1) & 0xFF
            if feedback:
                crc ^= POLY
    return crc


def write_frame(cmd, data):
    """A CRC-protected write frame: CMD, LEN, the data bytes and the CRC over all of them."""
    body = [cmd | WRITE_BIT, len(data)] + list(data)
    return body + [crc8(body)]


def verdict(frame, max_bytes=MAX_BYTES):
    """Outcome at CS_n rise of a whole-byte frame with CRC on, by the specification's drop rules
    in their order: drop, crc_error, apply (write) or read (a legal read frame)."""
    if len(frame) < 2:
        return "drop"
    after_cmd = len(frame) - 1
    length = frame[1]
    if frame[0] & WRITE_BIT:
        if crc8(frame) != 0:
            return "crc_error"
        if 1 <= length <= max_bytes and after_cmd == length + 2:
            return "apply"
        return "drop"
    if 1 <= length <= max_bytes and after_cmd == length + 1:
        return "read"
    return "drop"


def hex_bytes(text):
    words = text.split()
    if not all(re.fullmatch(r"[0-9A-Fa-f]{2}", word) for word in words):
        return None
    return [int(word, 16) for word in words]


def check_spec(path):
    """Every MOSI/MISO row of the worked-example table; returns the number of failures."""
    with open(path, encoding="utf-8") as spec:
        rows = re.findall(r"MOSI ``([0-9A-Za-z ]+)``(?:, MISO ``([0-9A-Za-z ]+)``)?", spec.read())
    if len(rows) < 2:
        print("FAIL: worked examples not found in", path)
        return 1
    failures = 0
    for mosi_text, miso_text in rows:
        mosi = hex_bytes(mosi_text)
        miso = hex_bytes(miso_text) if miso_text else []
        if mosi is None or miso is None:
            print("FAIL: worked example MOSI %s MISO %s is not all hex bytes"
                  % (mosi_text, miso_text))
            failures += 1
            continue
        if not miso_text:
            covered, table_crc = mosi[:-1], mosi[-1]
            label = "write MOSI " + mosi_text
            if verdict(mosi) != "apply":
                print("%s: not a good write frame (%s)" % (label, verdict(mosi)))
                failures += 1
        else:
            length = mosi[1]
            covered, table_crc = [mosi[0]] + miso[1:1 + length], miso[1 + length]
            label = "read MOSI %s MISO %s" % (mosi_text, miso_text)
        computed = crc8(covered)
        result = "ok" if computed == table_crc else "MISMATCH"
        print("%s: CRC over %s = %02X, table %02X, %s"
              % (label, " ".join("%02X" % b for b in covered), computed, table_crc, result))
        if computed != table_crc or crc8(covered + [computed]) != 0:
            failures += 1
    return failures


def vector_lines():
    """Each line: byte count, the bytes, their CRC (hex). Single bytes first, then random."""
    generator = random.Random(VECTOR_SEED)
    messages = [[0x88, 0x05, 0x05, 0x08, 0x04, 0x03, 0x03], [0x00, 0x5C], []]
    messages += [[value] for value in range(256)]
    for _ in range(RANDOM_VECTORS):
        length = generator.randint(1, MAX_VECTOR_BYTES)
        messages.append([generator.randrange(256) for _ in range(length)])
    lines = ["vectors %d" % len(messages)]
    for message in messages:
        lines.append(" ".join(["%d" % len(message)] + ["%02x" % b for b in message]
                              + ["%02x" % crc8(message)]))
    return lines


def frame_list():
    """Write frames with CRC on: good ones of every LEN, each cut at every byte boundary before its
    end (also cuts whose last kept byte is the CRC of the bytes before it, the old framing's
    undetected case), single-bit flips, a good CRC over a wrong LEN, and bytes beyond the CRC."""
    generator = random.Random(FRAME_SEED)
    frames = [write_frame(0x08, [0x05, 0x08, 0x04, 0x03, 0x03])]
    for index in range(RANDOM_FRAMES):
        length = 1 + index % MAX_BYTES
        cmd = generator.randrange(128)
        data = [generator.randrange(256) for _ in range(length)]
        if index % 2 and length > 1:
            # The last data byte is the CRC of what precedes it: the cut before the CRC byte
            # would have passed under CMD, D0 .. D(n-1), CRC
            data[-1] = crc8([cmd | WRITE_BIT, length] + data[:-1])
        frame = write_frame(cmd, data)
        frames.append(frame)
        frames += [frame[:count] for count in range(0, len(frame))]
        flip = generator.randrange(8 * len(frame))
        flipped = list(frame)
        flipped[flip // 8] ^= 0x80 >> (flip % 8)
        frames.append(flipped)
        if len(frame) < MAX_FRAME_BYTES:
            frames.append(frame + [generator.randrange(256)])
    # LEN and data byte count that disagree, or LEN out of range, each with a good CRC
    for length, data_bytes in [(0, 0), (0, 1), (1, 2), (2, 1), (3, 0), (MAX_BYTES, MAX_BYTES - 1),
                               (MAX_BYTES, MAX_BYTES + 1), (MAX_BYTES + 1, MAX_BYTES + 1),
                               (MAX_BYTES + 1, MAX_BYTES), (255, 1)]:
        body = [WRITE_BIT | generator.randrange(128), length]
        body += [generator.randrange(256) for _ in range(data_bytes)]
        frames.append(body + [crc8(body)])
    return frames


def frame_lines():
    """Each line: the verdict for SPI_MAX_BYTES = 8, byte count, the bytes (hex)."""
    frames = frame_list()
    lines = ["frames %d" % len(frames)]
    for frame in frames:
        lines.append(" ".join([verdict(frame), "%d" % len(frame)] + ["%02x" % b for b in frame]))
    return lines


def file_lines():
    return (["# generated by spi_crc8.py; regenerate with: " + REGENERATE]
            + vector_lines() + frame_lines())


def main(args):
    failures = check_spec(SPEC)
    if args[:1] == ["--write"] and len(args) == 2:
        with open(args[1], "w", encoding="utf-8") as out:
            out.write("\n".join(file_lines()) + "\n")
        print("wrote", args[1])
    elif args[:1] == ["--check"] and len(args) == 2:
        with open(args[1], encoding="utf-8") as committed:
            if committed.read().splitlines() != file_lines():
                print("FAIL:", args[1], "differs from the model; regenerate with:", REGENERATE)
                failures += 1
    elif args:
        print("arguments: [--write FILE | --check FILE]")
        return 2
    print("RESULT spi_crc8 failures=%d" % failures)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
