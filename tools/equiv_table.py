#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failures = 0
    print(f"{'unit':16} {'exit':>5} {'seconds':>8}  verdict")
    for unit in args.units:
        path = args.dir / unit / "result.json"
        if not path.is_file():
            print(f"{unit:16} {'-':>5} {'-':>8}  no result")
            failures += 1
            continue
        result = json.loads(path.read_text())
        passed = result["exit"] == 0 and result["verdict"] == "EQUIVALENT"
        failures += not passed
        print(f"{unit:16} {str(result['exit']):>5} {result['seconds']:>8}  {result['verdict']}")
    print(f"{len(args.units) - failures} of {len(args.units)} units proved equivalent")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
