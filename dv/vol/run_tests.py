#!/usr/bin/env python3
import functools
import os
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "vol", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import scenario_runner  # noqa: E402
import scenarios  # noqa: E402
import selfcheck  # noqa: E402
from vol_hash import Hasher, HASH_PKG, load_package  # noqa: E402
from vol_params import PROFILES  # noqa: E402
from vol_stim import write_files  # noqa: E402

WORKER_HASHERS = {}


# runs in a worker process, which keeps one hasher per profile and hash package
def generate(case, out_root, package_path):
    started = time.time()
    profile = case.get("profile", "full")
    if (profile, package_path) not in WORKER_HASHERS:
        WORKER_HASHERS[profile, package_path] = Hasher(PROFILES[profile], load_package(package_path))
    builder, lines, result = scenarios.build(case, WORKER_HASHERS[profile, package_path])
    folder = os.path.join(out_root, case["name"])
    write_files(folder, case["name"], profile, lines, result, builder.stim.notes)
    return time.time() - started


def main():
    parser = scenario_runner.parser("generate the meter's top-level scenarios with its model and run them",
                                    "vol_tb", os.path.join("dv", "tests", "cases", "vol"), "vol_tests",
                                    os.path.join("dv", "vol", "known_failures.txt"), os.cpu_count() or 1)
    parser.add_argument("--hash-package", default=HASH_PKG)
    args = parser.parse_args()
    return scenario_runner.main(args, lambda: selfcheck.run(vectors=200, quiet=True, path=args.hash_package),
                                functools.partial(generate, package_path=args.hash_package))


if __name__ == "__main__":
    sys.exit(main())
