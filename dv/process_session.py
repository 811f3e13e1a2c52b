"""Run a tool in a session of its own and end the whole session on a time-out."""

import os
import signal
import subprocess
import threading
import time

# Time a tool gets to stop its own children after SIGTERM, and the time the
# SIGKILL sweep may take
GRACE = 5.0
POLL = 0.2

# Sessions still running, for the signal handler below
live = set()
stopping = []


def members(session):
    """Live processes of a session, read from /proc."""
    found = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                stat = handle.read()
        except OSError:
            continue
        # After the command name, which may hold spaces: state, ppid, pgrp, session
        fields = stat[stat.rindex(")") + 2:].split()
        if int(fields[3]) == session and fields[0] not in ("Z", "X"):
            found.append(int(entry))
    return found


def exited(process):
    """True once the leader has exited. It is not reaped here, so its process
    id cannot be reused while the session is swept."""
    return os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOHANG | os.WNOWAIT) is not None


def sweep(process):
    """SIGKILL every process left in the leader's session; returns how many
    there were. Raises RuntimeError when some outlive the grace time."""
    deadline = time.monotonic() + GRACE
    ended = set()
    while True:
        left = members(process.pid)
        if not left:
            return len(ended)
        if time.monotonic() > deadline:
            raise RuntimeError(f"processes {', '.join(map(str, left))} of session {process.pid}"
                               f" still run after SIGKILL")
        for pid in left:
            try:
                os.kill(pid, signal.SIGKILL)
                ended.add(pid)
            except ProcessLookupError:
                pass
        time.sleep(0.05)


def end_all(signum, frame):
    """Interrupt or termination of the runner. A tool in a session of its own
    gets neither a terminal interrupt nor a signal sent to the runner's
    process group, so every live session is ended here, and no new one is
    started, before the runner stops."""
    stopping.append(signum)
    for process in list(live):
        try:
            sweep(process)
        except RuntimeError:
            pass
    if signum == signal.SIGINT:
        raise KeyboardInterrupt
    raise SystemExit(128 + signum)


if threading.current_thread() is threading.main_thread():
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        if signal.getsignal(number) in (signal.SIG_DFL, signal.default_int_handler):
            signal.signal(number, end_all)


def run(command, log, timeout, cwd=None, env=None):
    """Run command with its output to the open file log. Returns its exit code,
    or None when it ran past timeout seconds. Either way no process of its
    session is left when this returns.

    sby starts each of its tools in a process group of its own, so ending the
    group of sby misses them. They all stay in the session, which is what
    gets swept.
    """
    if not os.path.isdir("/proc"):
        raise RuntimeError("no /proc, so the processes of a session cannot be found")
    if stopping:
        raise RuntimeError(f"not started, the runner got signal {stopping[0]}")
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    live.add(process)
    deadline = time.monotonic() + timeout
    timed_out = False
    while not exited(process):
        if time.monotonic() > deadline:
            timed_out = True
            break
        time.sleep(POLL)

    # SIGTERM first, so that sby can stop its own tools and close its log
    running = 0
    if timed_out:
        running = len(members(process.pid))
        try:
            os.kill(process.pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
        grace = time.monotonic() + GRACE
        while not exited(process) and time.monotonic() < grace:
            time.sleep(POLL)
    try:
        left = sweep(process)
    finally:
        code = process.wait(timeout=GRACE)
        live.discard(process)
    tool = os.path.basename(command[0])
    log.flush()
    if timed_out:
        log.write(f"\ntime-out after {timeout} s with {running} processes in the session of {tool},"
                  f" {left} of them still running after SIGTERM, all ended\n")
    elif left:
        log.write(f"\n{left} processes of the session of {tool} outlived it and were ended\n")
    log.flush()
    return None if timed_out else code
