#!/usr/bin/env python3
# =============================================================================
# job_pool.py : job slots shared through the make jobserver
# =============================================================================
"""Job slots for the runners, shared with make and every other runner.

Under make -jN a runner takes its slots from make's jobserver, so that all
parts of a make call together run at most N jobs. Outside make, or under a
make without a jobserver, the runner has a pool of its own of --jobs slots.

Run as a script, it holds one slot while the command after "--" runs, for
shell scripts that start jobs of their own. With --own-lock FILE the slot may
also be the script's own slot, which is free while nobody holds a lock on FILE.
"""

import contextlib
import fcntl
import os
import re
import select
import shutil
import subprocess
import sys
import threading

SOURCE_FOLDERS = ("rtl", "dv", "sw", "formal")


# -----------------------------------------------------------------------------
# Slots
# -----------------------------------------------------------------------------
def jobserver_fifo():
    """Path of make's jobserver fifo, or None."""
    flags = os.environ.get("MAKEFLAGS", "")
    match = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
    if match and os.path.exists(match.group(1)):
        return match.group(1)
    return None


class JobPool:
    """Slots for child processes.

    A process started by make already holds one slot of its own, which goes
    to its first child. Every further child waits for a byte from the
    jobserver fifo and gives it back when it ends.
    """

    def __init__(self, jobs, own_slot=True):
        self.fifo_path = jobserver_fifo()
        self.lock = threading.Lock()
        self.own_slot_free = own_slot
        if self.fifo_path:
            self.fifo = os.open(self.fifo_path, os.O_RDWR | os.O_NONBLOCK)
            self.local = None
        else:
            self.fifo = None
            self.local = threading.Semaphore(max(1, jobs))

    @property
    def shared(self):
        return self.fifo is not None

    def acquire(self):
        if self.local is not None:
            self.local.acquire()
            return None

        # A waiter looks at the own slot again every half second, so that the
        # slot does not stay idle while its threads wait on the fifo.
        while True:
            with self.lock:
                if self.own_slot_free:
                    self.own_slot_free = False
                    return b""
            ready, _, _ = select.select([self.fifo], [], [], 0.5)
            if not ready:
                continue
            try:
                token = os.read(self.fifo, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token

    def release(self, token):
        if self.local is not None:
            self.local.release()
        elif token == b"":
            with self.lock:
                self.own_slot_free = True
        else:
            os.write(self.fifo, token)

    @contextlib.contextmanager
    def slot(self):
        token = self.acquire()
        try:
            yield
        finally:
            self.release(token)


# -----------------------------------------------------------------------------
# Run folders
# -----------------------------------------------------------------------------
def run_folder(path, source_root):
    """Make a working folder for one simulation.

    The simulator compiles its C model and keeps its temporary files in the
    folder it is started in, so every run starts in a folder of its own in
    the build tree. Links to the source folders let the file lists and the
    vector files keep their paths from the repository root.
    """
    os.makedirs(path, exist_ok=True)
    for folder in SOURCE_FOLDERS:
        target = os.path.join(source_root, folder)
        link = os.path.join(path, folder)
        if os.path.isdir(target) and not os.path.lexists(link):
            os.symlink(target, link)
    return path


# -----------------------------------------------------------------------------
# Tracked files
# -----------------------------------------------------------------------------
def tracked_files(root, folders=()):
    """Files that git tracks under root, limited to the given folders."""
    command = ["git", "-C", root, "ls-files", "-z", "--"] + list(folders)
    try:
        result = subprocess.run(command, capture_output=True, check=False)
    except OSError as error:
        sys.exit(f"git could not list the tracked files: {error}")
    if result.returncode != 0:
        sys.exit("git could not list the tracked files: "
                 + result.stderr.decode(errors="replace").strip())
    names = [name for name in result.stdout.decode().split("\0") if name]
    if not names:
        sys.exit(f"git lists no tracked files under {root}")
    return names


def copy_tracked(root, destination, folders=()):
    """Copy the tracked files into destination, with fresh time stamps."""
    for name in tracked_files(root, folders):
        source = os.path.join(root, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(destination, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copyfile(source, target)
        shutil.copymode(source, target)


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def run_with_slot(command, own_lock):
    """Run command on the own slot (a lock on own_lock) or a jobserver slot."""
    pool = JobPool(1, own_slot=False)
    lock = open(own_lock, "a") if own_lock else None
    if not pool.shared:
        return subprocess.run(command, check=False).returncode
    while True:
        if lock is not None:
            try:
                fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
                try:
                    return subprocess.run(command, check=False).returncode
                finally:
                    fcntl.flock(lock, fcntl.LOCK_UN)
            except BlockingIOError:
                pass
        ready, _, _ = select.select([pool.fifo], [], [], 0.5)
        if not ready:
            continue
        try:
            token = os.read(pool.fifo, 1)
        except (BlockingIOError, InterruptedError):
            continue
        if token:
            try:
                return subprocess.run(command, check=False).returncode
            finally:
                pool.release(token)


def main():
    arguments = sys.argv[1:]
    own_lock = None
    if arguments[:1] == ["--own-lock"] and len(arguments) > 1:
        own_lock = arguments[1]
        arguments = arguments[2:]
    if arguments[:1] != ["--"] or len(arguments) < 2:
        sys.exit("usage: job_pool.py [--own-lock FILE] -- COMMAND [ARGUMENTS]")
    return run_with_slot(arguments[1:], own_lock)


if __name__ == "__main__":
    sys.exit(main())
