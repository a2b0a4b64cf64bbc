#!/usr/bin/env python3
import os
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "syn", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import scenario_runner  # noqa: E402
import syn_scenarios  # noqa: E402
import syn_review  # noqa: E402,F401
import syn_edges  # noqa: E402,F401
import syn_kills  # noqa: E402,F401
import syn_closure  # noqa: E402,F401
import syn_selfcheck  # noqa: E402
from stimulus import write_files  # noqa: E402

DIGITS = {"desc_digits": 112, "verdict_digits": 24, "event_digits": 128}


# runs in a worker process
def generate(case, out_root):
    started = time.time()
    builder, lines, result = syn_scenarios.build(case)
    folder = os.path.join(out_root, case["name"])
    write_files(folder, case["name"], case.get("profile", "full"), lines, result, builder.stim.notes, **DIGITS)
    return time.time() - started


def main():
    parser = scenario_runner.parser("generate the proxy's top-level scenarios with its model and run them",
                                    "syn_tb", os.path.join("dv", "tests", "cases", "syn"), "syn_tests",
                                    os.path.join("dv", "syn", "known_failures.txt"), os.cpu_count() or 1)
    args = parser.parse_args()
    return scenario_runner.main(args, lambda: syn_selfcheck.run(vectors=200, quiet=True), generate)


if __name__ == "__main__":
    sys.exit(main())
