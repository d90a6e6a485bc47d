"""Rewrites package constants in place, for a proof at a small size.

Usage: jtg_size.py FILE NAME=VALUE... Each NAME must be declared exactly once
in FILE as a localparam. The job runs it on its own copy of the package.
"""

import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    path = Path(sys.argv[1])
    text = path.read_text()
    for setting in sys.argv[2:]:
        name, _, value = setting.partition("=")
        pattern = re.compile(r"(localparam\s+int\s+unsigned\s+" + re.escape(name) + r"\s*=\s*)[^;]+;")
        text, count = pattern.subn(lambda match: match.group(1) + value + ";", text)
        if count != 1:
            sys.exit(f"jtg_size: {name} declared {count} times in {path}")
    path.write_text(text)


if __name__ == "__main__":
    main()
