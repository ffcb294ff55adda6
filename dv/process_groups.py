#!/usr/bin/env python3
# =============================================================================
# process_groups.py : commands in sessions of their own, with bounded waits
# =============================================================================
"""Runs the commands of the test, mutant, proof and coverage scripts so that
no wait is without end and no process outlives its time-out or its runner.

subprocess.run with a time-out kills the direct child alone: a simulator, a
compiler, a solver or a synthesis step that the child started keeps running,
and one that holds the output pipes keeps a reader waiting until it ends.
Here each command starts a session of its own, and so a process group of its
own. When the command has not ended by its time-out, every process of its
session is killed, with every descendant of the command and every session and
process group that one of them leads (the proof tool starts each of its steps
in a group of its own). The pipes are then read for at most PIPE_GRACE
seconds more and closed, and the call reports the time-out with the output
read so far. A command that ends by itself leaves nothing behind either:
once its own process has ended, its pipes get PIPE_GRACE seconds, and what
is still running of it is killed. The process id of the command is reaped
only after that, so that no other process can take it while it names the
session.

Commands still running when the script ends, by its own end, an exception,
or SIGINT, SIGTERM or SIGHUP (once install() has run), are killed the same
way, and no new command starts after that. A second signal of the same kind
ends the script at once.
"""

import atexit
import concurrent.futures
import os
import selectors
import signal
import subprocess
import sys
import threading
import time

# Seconds that the output pipes may stay open after the command's own process
# has ended or has been killed
PIPE_GRACE = 10.0

# Seconds that a killed command may take before its process is reaped
REAP_GRACE = 10.0

# Rounds of kills, KILL_PAUSE seconds apart, until no process of a command
# is left running
KILL_ROUNDS = 50
KILL_PAUSE = 0.1

# Longest pause between two checks of a running command
POLL = 0.2

KB_PER_GB = 1024 * 1024
PAGE_GB = os.sysconf("SC_PAGE_SIZE") / 1024 / KB_PER_GB

SIGNALS = (signal.SIGINT, signal.SIGTERM, signal.SIGHUP)


class Stopping(RuntimeError):
    """The script is ending: no new command starts."""


# =============================================================================
# Processes of the machine
# =============================================================================

class ProcessTable:
    """Parents, sessions, groups, states, resident memory and command names
    of the machine's processes."""

    def __init__(self):
        self.children, self.members = {}, {}
        self.resident, self.names, self.states = {}, {}, {}
        for entry in os.listdir("/proc"):
            if not entry.isdigit():
                continue
            try:
                with open(f"/proc/{entry}/stat") as stat:
                    text = stat.read()
            except OSError:
                continue
            # the command name is in parentheses and may hold spaces
            name = text[text.find("(") + 1:text.rfind(")")]
            fields = text[text.rfind(")") + 2:].split()
            pid = int(entry)
            parent, group, session = int(fields[1]), int(fields[2]), int(fields[3])
            self.children.setdefault(parent, []).append(pid)
            self.members.setdefault(session, []).append(pid)
            if group != session:
                self.members.setdefault(group, []).append(pid)
            self.resident[pid] = int(fields[21]) * PAGE_GB
            self.names[pid] = name
            self.states[pid] = fields[0]

    def tree(self, root):
        """root, its descendants, and the members of every session or process
        group that one of them leads, also those whose parent has ended."""
        if root is None or root <= 1:
            return []
        found, seen, stack = [], set(), [root]
        while stack:
            pid = stack.pop()
            if pid in seen:
                continue
            seen.add(pid)
            if pid in self.resident:
                found.append(pid)
            stack += self.children.get(pid, []) + self.members.get(pid, [])
        return found

    def live(self, root):
        """The processes of tree(root) that have not ended."""
        return [pid for pid in self.tree(root) if self.states[pid] not in ("Z", "X")]

    def tree_resident(self, root):
        return sum(self.resident[pid] for pid in self.tree(root))

    def tree_names(self, root):
        return {self.names[pid] for pid in self.tree(root)}


def kill_trees(roots):
    """Kills each root's process group and every live process of its tree,
    round after round, until none is left or KILL_ROUNDS have passed.
    Returns the processes killed and those still running at the end."""
    killed, left = set(), []
    for _ in range(KILL_ROUNDS):
        table = ProcessTable()
        left = sorted({pid for root in roots for pid in table.live(root)})
        if not left:
            break
        for root in roots:
            try:
                os.killpg(root, signal.SIGKILL)
            except OSError:
                pass
        for pid in left:
            try:
                os.kill(pid, signal.SIGKILL)
                killed.add(pid)
            except OSError:
                pass
        time.sleep(KILL_PAUSE)
    return killed, left


# =============================================================================
# Commands of this script
# =============================================================================

# Popen of each command started and not yet reaped, by process id
_running = {}
_lock = threading.RLock()
_stopping = False
# A signal whose exception waits until a start in the main thread has
# recorded its command
_starting_in_main = False
_signal_pending = None


def stop_all():
    """Kills every command still running and lets no new one start."""
    global _stopping
    with _lock:
        _stopping = True
        roots = list(_running)
    if roots:
        kill_trees(roots)


def _raise_for_signal():
    global _signal_pending
    if _signal_pending is None or threading.current_thread() is not threading.main_thread():
        return
    signum, _signal_pending = _signal_pending, None
    if signum == signal.SIGINT:
        raise KeyboardInterrupt
    raise SystemExit(128 + signum)


def _on_signal(signum, frame):
    global _signal_pending
    signal.signal(signum, signal.SIG_DFL)
    _signal_pending = signum
    stop_all()
    if not _starting_in_main:
        _raise_for_signal()


def install():
    """Kills the commands still running on SIGINT, SIGTERM or SIGHUP before
    the script ends; call it from the main thread."""
    for signum in SIGNALS:
        if signal.getsignal(signum) is not signal.SIG_IGN:
            signal.signal(signum, _on_signal)


atexit.register(stop_all)


class Pool(concurrent.futures.ThreadPoolExecutor):
    """A thread pool that, left by an exception, kills the commands of its
    running jobs and drops the jobs not yet started before it waits for its
    threads."""

    def __exit__(self, kind, value, trace):
        if kind is not None:
            stop_all()
            self.shutdown(wait=True, cancel_futures=True)
            return False
        return super().__exit__(kind, value, trace)


def _start(command, cwd, env, capture):
    global _starting_in_main
    main = threading.current_thread() is threading.main_thread()
    pipe = subprocess.PIPE if capture else None
    with _lock:
        if _stopping:
            raise Stopping(f"not started, the script is ending: {command[0]}")
        if main:
            _starting_in_main = True
        try:
            process = subprocess.Popen(command, cwd=cwd, env=env, stdin=subprocess.DEVNULL,
                                       stdout=pipe, stderr=pipe, start_new_session=True)
            _running[process.pid] = process
        finally:
            if main:
                _starting_in_main = False
    return process


def _exited(process):
    """True once the command's own process has ended. It is not reaped here,
    so that its process id, which names its session, stays taken."""
    try:
        return os.waitid(os.P_PID, process.pid,
                         os.WEXITED | os.WNOHANG | os.WNOWAIT) is not None
    except ChildProcessError:
        return True


def _read(selector, output, until, process=None):
    """Reads the open pipes into output until both are closed or the
    monotonic time until has passed. With process, also stops PIPE_GRACE
    seconds after the command's own process has ended. Returns "closed",
    "held" (pipes open past the grace) or "late"."""
    ended, pause = None, 0.005
    while True:
        now = time.monotonic()
        if process is not None and ended is None and _exited(process):
            ended = now
        if not selector.get_map() and (process is None or ended is not None):
            return "closed"
        if now >= until:
            return "late"
        if ended is not None and now - ended >= PIPE_GRACE:
            return "held"
        wait = min(POLL, until - now)
        if selector.get_map():
            for key, _ in selector.select(wait):
                data = os.read(key.fd, 65536)
                if data:
                    output[key.fileobj].append(data)
                else:
                    selector.unregister(key.fileobj)
        else:
            # pipes closed or not captured: the command's end is polled
            time.sleep(min(pause, wait))
            pause = min(POLL, pause * 2)


def _text(chunks):
    text = b"".join(chunks).decode(errors="replace")
    return text.replace("\r\n", "\n").replace("\r", "\n")


def run(command, timeout, cwd=None, env=None, started=None, capture=True):
    """Runs command as subprocess.run(command, capture_output=capture,
    text=True, timeout=timeout) does, in a session of its own, with no input.

    started, when given, is called with the command's process id as soon as
    it runs. timeout None waits for the command's end: only for a command that
    bounds every step of its own. On a time-out every process of the command
    is killed and subprocess.TimeoutExpired carries the output read so far.
    Lines that tell of processes killed after the command's end, or of pipes
    left open, are added to its error output, or printed on this script's
    when the output is not captured."""
    process = _start(command, cwd, env, capture)
    pipes = [pipe for pipe in (process.stdout, process.stderr) if pipe is not None]
    output = {pipe: [] for pipe in pipes}
    notes = []
    selector = selectors.DefaultSelector()
    for pipe in pipes:
        selector.register(pipe, selectors.EVENT_READ)
    try:
        if started:
            started(process.pid)
        _raise_for_signal()
        until = float("inf") if timeout is None else time.monotonic() + timeout
        state = _read(selector, output, until, process)
        timed_out = state == "late"
        killed, left = kill_trees([process.pid])
        killed.discard(process.pid)
        if killed and not timed_out:
            notes.append(f"note: {len(killed)} processes of the command were still running "
                         "after its end and were killed")
        if left:
            notes.append(f"note: processes {' '.join(map(str, left))} of the command did not "
                         f"end after {KILL_ROUNDS * KILL_PAUSE:.0f} s of kills")
        if state != "closed" and _read(selector, output,
                                       time.monotonic() + PIPE_GRACE) != "closed":
            notes.append(f"note: the output pipes were still open {PIPE_GRACE:.0f} s after the "
                         "kill, so the output ends here")
    except BaseException:
        kill_trees([process.pid])
        raise
    finally:
        selector.close()
        for pipe in pipes:
            pipe.close()
        with _lock:
            _running.pop(process.pid, None)
        try:
            process.wait(timeout=REAP_GRACE)
        except subprocess.TimeoutExpired:
            notes.append(f"note: the command's process was not reaped {REAP_GRACE:.0f} s "
                         "after its kill")
    stdout = _text(output[process.stdout]) if capture else None
    stderr = _text(output[process.stderr]) if capture else None
    if notes and capture:
        stderr += "".join(note + "\n" for note in notes)
    elif notes:
        print("\n".join(notes), file=sys.stderr, flush=True)
    if timed_out:
        raise subprocess.TimeoutExpired(command, timeout, output=stdout, stderr=stderr)
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)
