#!/usr/bin/env python3
"""Regression runner on a copy"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import regress  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__, add_help=False)
    parser.add_argument("--root", required=True, help="copy to run in, in place of the repository")
    args, rest = parser.parse_known_args()

    # Point the runner at the copy, so test lists, file lists and logs resolve there
    regress.ROOT = os.path.abspath(args.root)
    sys.argv = [sys.argv[0]] + rest
    regress.main()


if __name__ == "__main__":
    main()
