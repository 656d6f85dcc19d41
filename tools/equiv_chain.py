#!/usr/bin/env python3
import argparse
import hashlib
import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from equiv import sources_digest  # noqa: E402


def sha256(path):
    return hashlib.sha256(path.read_bytes()).hexdigest()


def passed(result):
    return result.get("exit") == 0 and result.get("verdict") == "EQUIVALENT"


def load(path, problems):
    if not path.is_file():
        problems.append(f"no result {path}")
        return None
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        problems.append(f"unreadable result {path}: {error}")
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", type=pathlib.Path, required=True, help="RTL of the unit")
    parser.add_argument("--synth-netlist", type=pathlib.Path, required=True)
    parser.add_argument("--routed-netlist", type=pathlib.Path, required=True)
    parser.add_argument("--synth-result", type=pathlib.Path, required=True,
                        help="result.json of the synthesized netlist against the RTL")
    parser.add_argument("--routed-result", type=pathlib.Path,
                        help="result.json of the routed netlist against the synthesized one")
    parser.add_argument("--layout-input", type=pathlib.Path, help="the netlist that layout started from")
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="a parameter of the top in this configuration")
    args = parser.parse_args()
    parameters = sorted(args.parameter)

    problems = []
    for path in (args.file_list, args.synth_netlist, args.routed_netlist):
        if not path.is_file():
            problems.append(f"missing {path}")
    if problems:
        print(f"{args.top}: FAIL, " + "; ".join(problems))
        return 1
    synth_sha = sha256(args.synth_netlist)
    routed_sha = sha256(args.routed_netlist)

    # SYNTHESIZED NETLIST AGAINST THE RTL
    synth = load(args.synth_result, problems)
    if synth is not None:
        if not passed(synth):
            problems.append(f"the synthesized netlist's proof ended {synth.get('verdict')} "
                            f"with exit {synth.get('exit')}")
        if synth.get("netlist_sha256") != synth_sha:
            problems.append("the synthesized netlist is not the one its proof passed on")
        if synth.get("sources_sha256") != sources_digest(args.file_list):
            problems.append("the RTL is not the one the synthesized netlist was proved against")
        # Results written before equiv.py took parameters hold no list and were all of the default configuration.
        if synth.get("parameters", []) != parameters:
            problems.append(f"the synthesized netlist was proved with parameters {synth.get('parameters', [])}, "
                            f"not {parameters}")

    # ROUTED NETLIST AGAINST THE SYNTHESIZED ONE
    if args.routed_result:
        routed = load(args.routed_result, problems)
        if routed is not None:
            if not passed(routed):
                problems.append(f"the routed netlist's proof ended {routed.get('verdict')} "
                                f"with exit {routed.get('exit')}")
            if routed.get("golden_sha256") != synth_sha:
                problems.append("the routed netlist was not proved against this synthesized netlist")
            if routed.get("netlist_sha256") != routed_sha:
                problems.append("the routed netlist is not the one its proof passed on")

    if problems:
        print(f"{args.top}: FAIL, " + "; ".join(problems))
        return 1

    # Layout may have started from another netlist: the proofs still hold, but the figures of that run do not
    # belong to this chain.
    if args.layout_input and args.layout_input.is_file():
        same = sha256(args.layout_input) == synth_sha
        print(f"{args.top}: layout started from {'the' if same else 'another'} synthesized netlist")
    if args.routed_result:
        print(f"{args.top}: PASS, routed netlist {routed_sha[:12]} equals synthesized netlist {synth_sha[:12]}, "
              f"which equals the RTL ({synth['seconds']} s and {routed['seconds']} s)")
    else:
        print(f"{args.top}: the synthesized netlist {synth_sha[:12]} is proved against this RTL")
    return 0


if __name__ == "__main__":
    sys.exit(main())
