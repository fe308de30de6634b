#!/usr/bin/env python3

import re
import sys
import zlib

GZIP_MAGIC = b"\x1f\x8b"
PACKED_MARK = "//short"

# A number is a run of decimal digits without a leading zero, of at most nine
# digits. Longer runs and runs such as 01 inside hashed names stay text.
NUMBER = re.compile(r"(?<!\d)(?:0|[1-9]\d{0,8})(?!\d)")
BIT_ASSIGN = re.compile(r"assign (\S+)\[(\d+)\]=")
ESCAPED_OR_REFERENCE = re.compile(r"(\\\S+ )|@(\d+)")


class PackError(Exception):
    pass


def gzip_comment(data):
    flags = data[3]
    position = 10
    if flags & 0x04:
        position += 2 + int.from_bytes(data[10:12], "little")
    if flags & 0x08:
        position = data.index(b"\0", position) + 1
    if flags & 0x10:
        end = data.index(b"\0", position)
        return data[position:end].decode("latin-1")
    return None


def inflate(data):
    text = bytearray()
    while data:
        inflater = zlib.decompressobj(16 + zlib.MAX_WBITS)
        text += inflater.decompress(data)
        data = inflater.unused_data
        if not inflater.eof:
            raise PackError("gzip stream ends early")
    return bytes(text)


# REPEATED LINE
# Each field adds to the matching number of the line before; an empty field
# leaves it.
def repeat(previous, fields):
    changes = [int(field) if field else 0 for field in fields]
    parts = []
    position = 0
    for match, change in zip(NUMBER.finditer(previous), changes):
        value = int(match.group()) + change
        if value < 0:
            raise PackError("a number falls below zero")
        parts.append(previous[position:match.start()])
        parts.append(str(value))
        position = match.end()
    if len(parts) < 2 * len(changes):
        raise PackError(f"{len(changes)} changes for {len(parts) // 2} numbers")
    parts.append(previous[position:])
    return "".join(parts)


# CONTINUED ASSIGN
# The line drives the next bit of the vector that the line before assigned.
# @N stands for the bit N places below it in that vector.
def assigned_bit(line):
    match = BIT_ASSIGN.match(line)
    if not match:
        raise PackError("no bit assign before a continued assign")
    return match.group(1), int(match.group(2))


def continue_assign(vector, bit, expression):
    def name(reference):
        if reference.group(1):
            return reference.group(1)
        target = bit - int(reference.group(2))
        if target < 0:
            raise PackError(f"@{reference.group(2)} is below bit 0 of {vector}")
        return f"{vector}[{target}]"

    if "@" in expression:
        expression = ESCAPED_OR_REFERENCE.sub(name, expression)
    return f"assign {vector}[{bit}]={expression};"


def unpack(comment, lines, out):
    previous = None
    continued = None
    for number, body in enumerate(lines, 1):
        try:
            if body.startswith("="):
                if continued is None:
                    if previous is None:
                        raise PackError("continued assign of no line")
                    continued = assigned_bit(previous)
                vector, bit = continued[0], continued[1] + 1
                body = continue_assign(vector, bit, body[1:])
                continued = (vector, bit)
            else:
                continued = None
                if number == 1 and body == PACKED_MARK and comment:
                    body = f"/* {comment} */"
                elif body.startswith("^"):
                    if previous is None:
                        raise PackError("repeat of no line")
                    body = repeat(previous, body[1:].split(","))
        except (PackError, ValueError) as error:
            raise PackError(f"line {number}: {error}") from None
        previous = body
        out.write((body + "\n").encode("latin-1"))


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: unpack_stages.py STAGE.v [OUT.v]")
    path = sys.argv[1]
    try:
        with open(path, "rb") as stream:
            data = stream.read()
        out = open(sys.argv[2], "wb") if len(sys.argv) == 3 else sys.stdout.buffer
        with out:
            if not data.startswith(GZIP_MAGIC):
                out.write(data)
                return
            text = inflate(data)
            if not text.startswith(PACKED_MARK.encode() + b"\n"):
                out.write(text)
                return
            lines = text.decode("latin-1").split("\n")
            if lines[-1] == "":
                lines.pop()
            unpack(gzip_comment(data), lines, out)
    except (PackError, OSError, ValueError, zlib.error) as error:
        sys.exit(f"unpack_stages: {path}: {error}")


if __name__ == "__main__":
    main()
