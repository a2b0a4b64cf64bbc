"""Parallel jobs within the job slots of make, or within a fixed count without make."""
import os
import re
import threading
from concurrent.futures import ThreadPoolExecutor


def _fifo():
    match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    if not match:
        return None
    try:
        return os.open(match.group(1), os.O_RDWR)
    except OSError:
        return None


def run_all(function, items, jobs):
    # under make -jN this process already holds one slot, and every further job takes a token from
    # the jobserver, so all runners of one make share its N slots
    fifo = _fifo()
    own_slot = threading.Lock()

    def job(item):
        if fifo is None or own_slot.acquire(blocking=False):
            try:
                return function(item)
            finally:
                if fifo is not None:
                    own_slot.release()
        token = os.read(fifo, 1)
        try:
            return function(item)
        finally:
            os.write(fifo, token)

    workers = max(1, jobs if fifo is None else max(jobs, os.cpu_count() or 1))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        return list(pool.map(job, items))
