"""Parallel jobs within the job slots of make, or within a fixed count without make."""
import os
import re
import select
import threading
from concurrent.futures import ThreadPoolExecutor


def _fifo():
    match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    if not match:
        return None
    try:
        fifo = os.open(match.group(1), os.O_RDWR)
    except OSError:
        return None
    os.set_blocking(fifo, False)
    return fifo


def run_all(function, items, jobs):
    # under make -jN this process already holds one slot, and every further job takes a token from
    # the jobserver, so all runners of one make share its N slots
    fifo = _fifo()
    own_slots = threading.Semaphore(1 if fifo is not None else max(1, jobs))

    # a slot is taken before its job is handed to a thread, so that no queued job waits on a token
    # while the own slot is free
    def take_slot():
        while True:
            if own_slots.acquire(timeout=0.0 if fifo is not None else None):
                return None
            select.select([fifo], [], [], 0.2)
            try:
                token = os.read(fifo, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def job(item, token):
        try:
            return function(item)
        finally:
            if token is None:
                own_slots.release()
            else:
                os.write(fifo, token)

    with ThreadPoolExecutor(max_workers=max(1, len(items))) as pool:
        futures = [pool.submit(job, item, take_slot()) for item in items]
        return [future.result() for future in futures]
