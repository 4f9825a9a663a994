#!/usr/bin/env python3
# =============================================================================
# job_slots.py : worker slots shared through the make jobserver
# =============================================================================
import os
import re
import select
import threading


def jobserver_fds():
    """Own non-blocking read end and the write end of the jobserver of an
    enclosing make -j, or None."""
    flags = os.environ.get("MAKEFLAGS", "")
    match = re.search(r"--jobserver-auth=(\S+)", flags)
    if not match:
        return None
    auth = match.group(1)
    try:
        if auth.startswith("fifo:"):
            fd = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
            return fd, fd
        read_fd, write_fd = (int(part) for part in auth.split(","))
        os.fstat(write_fd)
        # A read end of its own keeps make's end blocking for make.
        return os.open("/proc/self/fd/%d" % read_fd, os.O_RDONLY | os.O_NONBLOCK), write_fd
    except (OSError, ValueError):
        return None


class JobSlots:
    """At most `jobs` workers at once. Under make -j every worker past the
    first also holds one token of make's jobserver, so that all runners of
    one make call share its job count."""

    def __init__(self, jobs):
        self.local = threading.Semaphore(max(1, jobs))
        self.lock = threading.Lock()
        self.implicit_free = True
        self.fds = jobserver_fds()

        # A waiter blocked on the jobserver must also see the implicit slot
        # come back, or the runner idles while other runners hold every token.
        self.wake_read, self.wake_write = os.pipe()
        os.set_blocking(self.wake_read, False)
        os.set_blocking(self.wake_write, False)

    def take_implicit(self):
        with self.lock:
            if self.implicit_free:
                self.implicit_free = False
                return True
        return False

    def acquire(self):
        self.local.acquire()
        while True:
            if self.take_implicit() or self.fds is None:
                return None
            ready, _, _ = select.select([self.fds[0], self.wake_read], [], [])
            if self.wake_read in ready:
                try:
                    os.read(self.wake_read, 64)
                except BlockingIOError:
                    pass
                continue
            try:
                token = os.read(self.fds[0], 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token
            # end of file: the jobserver is gone, so the local count alone holds
            self.fds = None
            return None

    def release(self, token):
        if token is None:
            with self.lock:
                self.implicit_free = True
            try:
                os.write(self.wake_write, b"w")
            except BlockingIOError:
                pass
        else:
            os.write(self.fds[1], token)
        self.local.release()
