#!/usr/bin/env python3
# ==============================================================================
# pool.py : job slots, longest-first scheduling and run records
# ==============================================================================
"""Shared by the test, coverage and mutant runners.

Slots come from make's jobserver when the runner is started by a parallel make,
so that every CI step draws on one pool of cores, and from a local count
otherwise. Run times are recorded as processor seconds (user and system) of
each run and its children, which do not depend on the load of the machine.
"""

import fcntl
import hashlib
import heapq
import itertools
import os
import select
import shlex
import shutil
import signal
import subprocess
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DURATIONS = ROOT / "dv" / "scripts" / "durations.tsv"


# ------------------------------------------------------------------------------
# Job slots
# ------------------------------------------------------------------------------
def _jobserver():
    """Descriptor of make's jobserver fifo, or None. A jobserver on an
    inherited pipe is not used, because make closes the pipe for recipes that
    it does not take as recursive."""
    for word in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if word.startswith("--jobserver-auth=fifo:"):
            try:
                return os.open(word[len("--jobserver-auth=fifo:"):],
                               os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                return None
    return None


class Slots:
    """At most `jobs` jobs at once, each holding one jobserver token when
    there is a jobserver. The runner's own slot counts as the first token."""

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.cap = threading.Semaphore(self.jobs)
        self.gather = threading.Lock()
        self.cond = threading.Condition()
        self.own_free = True
        self.waiting = 0
        self.spare = []
        self.closed = False
        self.server = _jobserver()
        self.reader = None
        if self.server is not None:
            self.reader = threading.Thread(target=self._read, daemon=True)
            self.reader.start()

    def _read(self):
        # Reads tokens only while a job waits. A waiter can also be served by
        # the runner's own slot coming back, so a token read when nobody waits
        # any more goes straight back to make.
        while True:
            with self.cond:
                while self.waiting <= len(self.spare) and not self.closed:
                    self.cond.wait()
                if self.closed:
                    return
            ready, _, _ = select.select([self.server], [], [], 0.2)
            if not ready:
                continue
            try:
                token = os.read(self.server, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if not token:
                continue
            with self.cond:
                if self.waiting > len(self.spare):
                    self.spare.append(token)
                    self.cond.notify_all()
                else:
                    os.write(self.server, token)

    def close(self):
        """Stop reading and give back every token not in use."""
        if self.reader is None:
            return
        with self.cond:
            self.closed = True
            self.cond.notify_all()
        self.reader.join()
        with self.cond:
            while self.spare:
                os.write(self.server, self.spare.pop())

    def _take(self):
        self.cap.acquire()
        if self.server is None:
            return b""
        with self.cond:
            self.waiting += 1
            self.cond.notify_all()
            while not self.own_free and not self.spare:
                self.cond.wait()
            self.waiting -= 1
            if self.own_free:
                self.own_free = False
                token = None
            else:
                token = self.spare.pop()
            while len(self.spare) > self.waiting:
                os.write(self.server, self.spare.pop())
            return token

    def _give(self, token):
        if self.server is not None:
            with self.cond:
                if token is None:
                    self.own_free = True
                elif self.waiting > len(self.spare):
                    self.spare.append(token)
                else:
                    os.write(self.server, token)
                self.cond.notify_all()
        self.cap.release()

    def acquire(self, weight=1):
        weight = min(weight, self.jobs)
        if weight == 1:
            return [self._take()]
        # One job at a time gathers several slots, so two cannot block each other
        with self.gather:
            return [self._take() for _ in range(weight)]

    def release(self, tokens):
        for token in tokens:
            self._give(token)


# ------------------------------------------------------------------------------
# Scheduler: the job of highest priority starts whenever a slot is free
# ------------------------------------------------------------------------------
class Scheduler:
    def __init__(self, slots):
        self.slots = slots
        self.heap = []
        self.order = itertools.count()
        self.cond = threading.Condition()
        self.running = 0
        self.errors = []

    def submit(self, priority, function, *args, weight=1, group=None):
        weight = max(1, min(weight, self.slots.jobs))
        with self.cond:
            heapq.heappush(self.heap, (-priority, next(self.order), group, weight,
                                       function, args))
            self.cond.notify_all()

    def cancel(self, group):
        """Drop the jobs of a group that have not started."""
        with self.cond:
            self.heap = [job for job in self.heap if job[2] != group]
            heapq.heapify(self.heap)
            self.cond.notify_all()

    def _work(self, job, tokens):
        try:
            job[4](*job[5])
        except BaseException as error:  # reported after the run, never lost
            with self.cond:
                self.errors.append(error)
        finally:
            self.slots.release(tokens)
            with self.cond:
                self.running -= 1
                self.cond.notify_all()

    def run(self):
        while True:
            with self.cond:
                while not self.heap and self.running:
                    self.cond.wait()
                if not self.heap:
                    break
                weight = self.heap[0][3]
            tokens = self.slots.acquire(weight)
            with self.cond:
                if not self.heap:
                    self.slots.release(tokens)
                    continue
                job = heapq.heappop(self.heap)
                if job[3] > len(tokens):
                    # A heavier job came first meanwhile: put it back and retry
                    heapq.heappush(self.heap, job)
                    self.slots.release(tokens)
                    continue
                self.slots.release(tokens[job[3]:])
                tokens = tokens[:job[3]]
                self.running += 1
            threading.Thread(target=self._work, args=(job, tokens), daemon=True).start()
        self.slots.close()
        if self.errors:
            raise self.errors[0]


# ------------------------------------------------------------------------------
# Timed processes
# ------------------------------------------------------------------------------
_LIVE = set()
_LIVE_LOCK = threading.Lock()


def stop_all(*_):
    with _LIVE_LOCK:
        for pid in list(_LIVE):
            try:
                os.killpg(pid, signal.SIGKILL)
            except OSError:
                pass


_GROUPS = {}


def stop_group(group):
    """Kill the running processes started under a group name."""
    with _LIVE_LOCK:
        for pid in list(_GROUPS.get(group, ())):
            try:
                os.killpg(pid, signal.SIGKILL)
            except OSError:
                pass


def run_timed(cmd, cwd, out, timeout=None, shell=False, env=None, group=None):
    """Run cmd with its output in `out`. Returns (exit code, processor
    seconds, timed out). A time-out kills the whole process group."""
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                            shell=shell, env=env, start_new_session=True)
    with _LIVE_LOCK:
        _LIVE.add(proc.pid)
        if group is not None:
            _GROUPS.setdefault(group, set()).add(proc.pid)
    expired = threading.Event()

    def expire():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except OSError:
            pass

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.daemon = True
        timer.start()
    try:
        while True:
            try:
                _, status, usage = os.wait4(proc.pid, 0)
                break
            except InterruptedError:
                continue
    finally:
        if timer:
            timer.cancel()
        with _LIVE_LOCK:
            _LIVE.discard(proc.pid)
            if group is not None:
                _GROUPS[group].discard(proc.pid)
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


def install_stop_handlers():
    def handler(number, _frame):
        stop_all()
        raise SystemExit(128 + number)
    signal.signal(signal.SIGTERM, handler)
    signal.signal(signal.SIGINT, handler)


# ------------------------------------------------------------------------------
# Pre-steps shared by every run with the same commands
# ------------------------------------------------------------------------------
_DIGEST = {}


def sources_digest(root):
    """Digest of every source file of the tree, so that a pre-step is shared
    only between runs of the same sources. A pre-step can run the simulator on
    the RTL, and a mutant's copy must never take another tree's result."""
    root = Path(root)
    if root not in _DIGEST:
        digest = hashlib.sha1()
        for folder, dirs, files in os.walk(root):
            here = Path(folder)
            dirs[:] = sorted(d for d in dirs if d != "__pycache__" and
                             not (here == root and d in ("build", ".git")))
            for name in sorted(files):
                path = here / name
                if not path.is_file():
                    continue
                digest.update(str(path.relative_to(root)).encode())
                digest.update(path.read_bytes())
        _DIGEST[root] = digest.hexdigest()
    return _DIGEST[root]


def run_pre(steps, run, root, out, cache, expand):
    """Run the pre-steps of a run in its folder. With a cache folder, the steps
    run once per set of commands and their files are copied to each run.
    Returns (exit code of the failing step or 0, processor seconds)."""
    if not steps:
        return 0, 0.0
    if cache is None:
        cpu = 0.0
        for step in steps:
            cmd = expand(step, run)
            out.write(f"$ {cmd}\n")
            out.flush()
            code, used, _ = run_timed(cmd, root, out, shell=True)
            cpu += used
            if code:
                return code, cpu
        return 0, cpu

    cache = Path(cache).resolve()
    cache.mkdir(parents=True, exist_ok=True)
    key = hashlib.sha1("\n".join([sources_digest(root)] + list(steps)).encode()).hexdigest()[:16]
    folder = cache / key
    cpu = 0.0
    with open(cache / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        done = folder / ".done"
        if not done.is_file():
            shutil.rmtree(folder, ignore_errors=True)
            folder.mkdir(parents=True)
            for step in steps:
                cmd = expand(step, folder)
                out.write(f"$ {cmd}\n")
                out.flush()
                code, used, _ = run_timed(cmd, root, out, shell=True)
                cpu += used
                if code:
                    return code, cpu
            done.write_text(time.strftime("%Y-%m-%d %H:%M:%S\n"))
        else:
            for step in steps:
                out.write(f"$ {expand(step, folder)}  (run before)\n")
    out.write(f"pre-step files copied from {folder}\n")
    out.flush()
    for item in folder.iterdir():
        if item.name == ".done":
            continue
        target = Path(run) / item.name
        if item.is_dir():
            shutil.copytree(item, target, dirs_exist_ok=True)
        else:
            shutil.copy2(item, target)
    return 0, cpu


# ------------------------------------------------------------------------------
# Run records
# ------------------------------------------------------------------------------
def read_durations(path=DURATIONS):
    """{(kind, name): processor seconds} from a durations table."""
    table = {}
    path = Path(path)
    if not path.is_file():
        return table
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) >= 3:
            try:
                table[(fields[0], fields[1])] = float(fields[2])
            except ValueError:
                continue
    return table


class Record:
    """Processor seconds of each job of one runner, written as it goes."""

    def __init__(self, path):
        self.path = Path(path)
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.path.write_text("")
        self.lock = threading.Lock()

    def add(self, kind, name, cpu, wall, extra=""):
        with self.lock, self.path.open("a") as out:
            out.write(f"{kind}\t{name}\t{cpu:.1f}\t{wall:.1f}\t{extra}\n")
