#!/usr/bin/env python3
import json
import os
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "syn", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import scenario_runner  # noqa: E402
import syn_scenarios  # noqa: E402
import syn_selfcheck  # noqa: E402
import syn_traces  # noqa: E402,F401  registers the trace generators
from stimulus import parse_stim, write_files  # noqa: E402
from syn_params import (  # noqa: E402
    PROFILES, SYN, ACK, RST, FIN, ACT_OPEN, REASONS, REC_INSERT, INS_LEARNED, ipv4_mapped, parse_desc,
    unpack_record, unpack_verdict,
)

DIGITS = {"desc_digits": 112, "verdict_digits": 24, "event_digits": 128}
LATENCY = PROFILES["full"].verdict_latency
FLOOD_SYNS = 150_000
FLOOD_ACKS = 30_000
LEGIT_CONNECTIONS = 1000
ADMITTED_LIMIT = 1
REFUSED_LIMIT = 0.001


# runs in a worker process
def generate(case, out_root):
    started = time.time()
    builder, lines, result = syn_scenarios.build(case)
    folder = os.path.join(out_root, case["name"])
    write_files(folder, case["name"], case.get("profile", "full"), lines, result, builder.stim.notes, **DIGITS)
    with open(os.path.join(folder, "trace.json"), "w") as handle:
        json.dump(builder.trace_info, handle)
    return time.time() - started


def read_pairs(path):
    with open(path) as handle:
        return [(int(parts[0]), int(parts[1], 16)) for parts in (line.split() for line in handle) if parts]


def load_trace(folder):
    _, lines = parse_stim(os.path.join(folder, "stim.txt"))
    with open(os.path.join(folder, "exp_accept.txt")) as handle:
        accepts = [int(line) for line in handle if line.strip()]
    trace = {
        "descs": [parse_desc(line[2]) for line in lines if line[0] == "H"],
        "ready_low": [line for line in lines if line[0] in ("VR", "ER") and not line[2]],
        "accepts": accepts,
        "verdicts": [(cycle, unpack_verdict(value)) for cycle, value in read_pairs(os.path.join(folder, "exp_verdict.txt"))],
        "records": [unpack_record(value) for _, value in read_pairs(os.path.join(folder, "exp_event.txt"))],
    }
    with open(os.path.join(folder, "trace.json")) as handle:
        trace["info"] = json.load(handle)
    return trace


def header_key(desc):
    """The flow of a header as (client, client port, server, server port), taking port 80 as the server's."""
    if desc.dst_port == 80:
        return ipv4_mapped(desc.src), desc.src_port, ipv4_mapped(desc.dst), desc.dst_port
    return ipv4_mapped(desc.dst), desc.dst_port, ipv4_mapped(desc.src), desc.src_port


def record_key(record):
    return record["client_addr"], record["client_port"], record["server_addr"], record["server_port"]


def score_common(trace, figures, failures):
    headers = len(trace["descs"])
    accepts = trace["accepts"]
    verdicts = trace["verdicts"]
    figures["headers"] = headers
    if headers != trace["info"]["headers"]:
        failures.append(f"{headers} headers, expected {trace['info']['headers']}")
    if len(accepts) != headers or len(verdicts) != headers:
        failures.append(f"{len(accepts)} accepts and {len(verdicts)} verdicts for {headers} headers")
        return
    figures["accept cycles"] = accepts[-1] - accepts[0] + 1
    if figures["accept cycles"] != headers:
        failures.append(f"the headers took {figures['accept cycles']} cycles, so the input stalled")
    latencies = {cycle - accept for (cycle, _), accept in zip(verdicts, accepts)}
    figures["verdict latency"] = "/".join(str(value) for value in sorted(latencies))
    if latencies != {LATENCY}:
        failures.append(f"verdict latencies {sorted(latencies)}, expected {LATENCY} for every header")
    if trace["ready_low"]:
        failures.append("verdict or event ready is not held high")


def score_flood(trace, figures, failures):
    info = trace["info"]
    legit = {tuple(entry) for entry in info["legit"]}
    established = {tuple(entry) for entry in info["established"]}
    known = legit | established
    syns = acks = admitted = 0
    admitted_keys = set()
    opened = set()
    for desc, (_, verdict) in zip(trace["descs"], trace["verdicts"]):
        key = header_key(desc)
        if key in known:
            if verdict["action"] == ACT_OPEN:
                opened.add(key)
            continue
        flags = desc.flags & (SYN | ACK | RST)
        if flags == SYN:
            syns += 1
        elif flags == ACK:
            acks += 1
            if REASONS[verdict["reason"]] == "cookie valid":
                admitted += 1
                admitted_keys.add(key)
    figures["spoofed SYNs"] = syns
    figures["random ACKs"] = acks
    figures["legitimate connections"] = len(legit)
    figures["established connections"] = len(established)
    if syns < FLOOD_SYNS or acks < FLOOD_ACKS or len(legit) < LEGIT_CONNECTIONS:
        failures.append("the trace is short of its spoofed SYNs, random ACKs or legitimate connections")

    figures["legitimate connections opened"] = len(opened & legit)
    if opened & legit != legit:
        failures.append(f"{len(legit - opened)} legitimate connections got no OPEN verdict")
    errors = info.get("endpoint_errors")
    if errors is None:
        failures.append("no endpoint results in trace.json")
    else:
        figures["connections failing an endpoint check"] = len(errors)
        for name, texts in list(errors.items())[:5]:
            failures.append(f"endpoint check of {name}: {'; '.join(texts[:2])}")

    inserts = [record for record in trace["records"] if record["kind"] == REC_INSERT]
    stray = [record for record in inserts if record_key(record) not in known | admitted_keys]
    figures["inserts by flood headers"] = len(stray)
    if stray:
        failures.append(f"{len(stray)} insert records of flows that no valid cookie or learning admits")
    learned = [record_key(record) for record in inserts if record["cause"] == INS_LEARNED]
    figures["established connections learned once"] = sum(1 for key in established if learned.count(key) == 1)
    if sorted(learned) != sorted(established):
        failures.append(f"learned {len(learned)} flows, expected each of the {len(established)} established once")

    figures["random ACKs admitted"] = admitted
    if admitted > ADMITTED_LIMIT:
        failures.append(f"{admitted} random ACKs admitted, limit {ADMITTED_LIMIT}")


def score_capacity(trace, figures, failures):
    fill = trace["info"]["fill"]
    handshakes = []
    open_flows = set()
    least_open = None
    for desc, (_, verdict) in zip(trace["descs"], trace["verdicts"]):
        key = header_key(desc)
        reason = REASONS[verdict["reason"]]
        inbound = desc.dst_port == 80
        if inbound and desc.flags == ACK:
            handshakes.append(reason)
            if len(handshakes) > fill:
                least_open = len(open_flows) if least_open is None else min(least_open, len(open_flows))
            if reason == "cookie valid":
                open_flows.add(key)
        elif not inbound and desc.flags & FIN:
            open_flows.discard(key)
    wrong = [reason for reason in handshakes if reason not in ("cookie valid", "table full")]
    if wrong:
        failures.append(f"{len(wrong)} handshakes without a valid cookie ({wrong[0]})")
    held = handshakes[fill:]
    refused = held.count("table full")
    figures["handshakes in the fill"] = min(len(handshakes), fill)
    figures["refused in the fill"] = handshakes[:fill].count("table full")
    figures["handshakes held at 70%"] = len(held)
    figures["refused held at 70%"] = refused
    figures["open flows at the least"] = least_open
    if not held:
        failures.append("no handshake after the fill")
        return
    share = refused / len(held)
    figures["refused share"] = f"{100 * share:.4f}%"
    if share > REFUSED_LIMIT:
        failures.append(f"{100 * share:.4f}% of the handshakes refused, limit {100 * REFUSED_LIMIT}%")


def sim_passed(folder, name):
    path = os.path.join(folder, "sim.log")
    if not os.path.isfile(path):
        return False
    with open(path) as handle:
        return f"PASS {name}" in handle.read().split("\n")


def score(folder, name, model_only):
    figures = {}
    failures = []
    try:
        trace = load_trace(folder)
    except (OSError, ValueError) as error:
        return figures, [f"cannot read the trace: {error}"]
    score_common(trace, figures, failures)
    if trace["info"]["kind"] == "flood":
        score_flood(trace, figures, failures)
    else:
        score_capacity(trace, figures, failures)
    if not model_only and not sim_passed(folder, name):
        failures.append("the RTL run did not pass, so these are the model's figures only")
    return figures, failures


def main():
    parser = scenario_runner.parser("generate the proxy's target traces with its model, run them on the RTL and "
                                    "score them", "syn_tb", os.path.join("dv", "tests", "cases", "syn_targets"),
                                    "syn_targets", os.path.join("dv", "syn", "targets_known_failures.txt"), 3)
    parser.add_argument("--score-only", action="store_true", help="score the folders of an earlier run")
    args = parser.parse_args()
    status = 0
    if not args.score_only:
        status = scenario_runner.main(args, lambda: syn_selfcheck.run(vectors=200, quiet=True), generate)
    model_only = args.generate_only
    missed = 0
    for case in scenario_runner.load_cases(args.cases, set(args.only)):
        name = case["name"]
        figures, failures = score(os.path.join(args.out, name), name, model_only)
        print(f"{name}:")
        for label, value in figures.items():
            print(f"  {label}: {value}")
        for text in failures:
            print(f"  FAIL {text}")
        print(f"  {'met' if not failures else 'MISSED'}")
        missed += bool(failures)
    print(f"{missed} traces missed a target" if missed else "every target met")
    return status or int(bool(missed))


if __name__ == "__main__":
    sys.exit(main())
