#!/usr/bin/env python3
"""Source filter for Verilator that keeps the unit testbench's test tasks out of line."""
import fnmatch
import re
import sys

# Verilator inlines every task into its caller, so the test sequences of the
# included .svh files became one coroutine of some 700,000 lines that gcc could
# not build in 18 minutes. We mark each task and function there no_inline, so
# that every one is a C++ function of its own. The mark goes at the end of the
# header, which keeps line numbers, and the files on disk stay as they are.
PATTERNS = ["dv/lsu/tb/*.svh"]
HEADER = re.compile(r"^([ \t]*(?:task|function)\s[^;]*;)", re.MULTILINE)
MARK = rb" /*verilator no_inline_task*/"


def filtered(name, data):
    if not any(fnmatch.fnmatch(name, pattern) for pattern in PATTERNS):
        return data
    text = data.decode()
    return HEADER.sub(lambda match: match.group(1) + MARK.decode(), text).encode()


def main():
    for request in sys.stdin:
        match = re.fullmatch(r'read "(.*)"', request.strip())
        if not match:
            sys.stderr.write(f"no_inline.py: unexpected request {request!r}\n")
            return 1
        name = match.group(1)
        with open(name, "rb") as handle:
            data = filtered(name, handle.read())
        sys.stdout.buffer.write(b"Content-Length: %d\n" % len(data))
        sys.stdout.buffer.write(data)
        sys.stdout.buffer.flush()
    return 0


if __name__ == "__main__":
    sys.exit(main())
