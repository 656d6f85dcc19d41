#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", type=pathlib.Path, required=True)
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="a parameter of the configuration, whose results lie in <unit>.<NAME><VALUE>..")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    parameters = sorted(args.param)
    suffix = "".join("." + parameter.replace("=", "") for parameter in parameters)

    failures = 0
    width = max(16, *(len(unit + suffix) for unit in args.units))
    print(f"configuration: {' '.join(parameters) if parameters else 'default'}")
    print(f"{'unit':{width}} {'exit':>5} {'seconds':>8}  verdict")
    for unit in args.units:
        path = args.dir / (unit + suffix) / "result.json"
        if not path.is_file():
            print(f"{unit + suffix:{width}} {'-':>5} {'-':>8}  no result")
            failures += 1
            continue
        result = json.loads(path.read_text())
        # Results written before equiv.py took parameters hold no list and were all of the default configuration.
        proved_with = result.get("parameters", [])
        passed = result["exit"] == 0 and result["verdict"] == "EQUIVALENT" and proved_with == parameters
        failures += not passed
        verdict = result["verdict"] if proved_with == parameters else f"proved with {proved_with}, not {parameters}"
        print(f"{unit + suffix:{width}} {str(result['exit']):>5} {result['seconds']:>8}  {verdict}")
    print(f"{len(args.units) - failures} of {len(args.units)} units proved equivalent")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
