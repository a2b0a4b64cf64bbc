#!/usr/bin/env python3
import os
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import scenario_runner  # noqa: E402
import scenarios  # noqa: E402
import selfcheck  # noqa: E402
from shm_hash import Hasher  # noqa: E402
from shm_params import PROFILES  # noqa: E402
from stimfile import write_files  # noqa: E402

WORKER_HASHERS = {}


# runs in a worker process, which keeps one hasher per profile
def generate(case, out_root):
    started = time.time()
    profile = case.get("profile", "full")
    if profile not in WORKER_HASHERS:
        WORKER_HASHERS[profile] = Hasher(PROFILES[profile])
    builder, lines, result = scenarios.build(case, WORKER_HASHERS[profile])
    folder = os.path.join(out_root, case["name"])
    write_files(folder, case["name"], profile, lines, result, builder.stim.notes)
    return time.time() - started


def main():
    parser = scenario_runner.parser("generate the top-level scenarios with the model and run them", "tb",
                                    os.path.join("dv", "tests", "cases"), "tests",
                                    os.path.join("dv", "tests", "known_failures.txt"),
                                    max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    return scenario_runner.main(args, lambda: selfcheck.run(vectors=500, quiet=True), generate)


if __name__ == "__main__":
    sys.exit(main())
