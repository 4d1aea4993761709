"""Job slots shared with make's jobserver, so that every runner under one make -j N
keeps to the same N."""

import os
import re
import select
import threading


class JobSlots:
    """Each job takes a slot before it starts and gives it back when it ends.

    Under make -j N the slots are make's tokens, and the slot that make gave
    the recipe itself is used first. Without a jobserver the runner's own job
    count alone limits it.
    """

    def __init__(self, jobs):
        self.cap = threading.BoundedSemaphore(max(1, jobs))
        self.lock = threading.Lock()
        self.turn = threading.Condition()
        self.next_ticket = self.serving = 0
        self.own_free = True
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        auth = re.findall(r"--jobserver-(?:auth|fds)=(\S+)", flags)
        if not auth or auth[-1].startswith("-"):
            return
        try:
            if auth[-1].startswith("fifo:"):
                # Our own open file, so non-blocking reads leave make's untouched
                self.read_fd = os.open(auth[-1][5:], os.O_RDWR | os.O_NONBLOCK)
                self.write_fd = self.read_fd
            else:
                read_fd, write_fd = (int(fd) for fd in auth[-1].split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    def acquire(self):
        """A slot; blocks until one is free. Waiters get their slots in the order
        they asked, so that a runner's longest jobs, asked for first, start first."""
        self.cap.acquire()
        if self.read_fd is None:
            return None
        with self.turn:
            ticket = self.next_ticket
            self.next_ticket += 1
            self.turn.wait_for(lambda: self.serving == ticket)
        try:
            return self.take()
        finally:
            with self.turn:
                self.serving += 1
                self.turn.notify_all()

    def take(self):
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            # Poll, so that our own slot is taken as soon as it is given back
            if select.select([self.read_fd], [], [], 0.2)[0]:
                token = self.read_one()
                if token:
                    return token

    def release(self, token):
        if token:
            os.write(self.write_fd, token)
        elif token is not None:
            with self.lock:
                self.own_free = True
        self.cap.release()

    def lend(self):
        """Hands our own slot to make while this runner only waits, as for an image
        that another runner builds. Returns whether it was lent."""
        with self.lock:
            if self.read_fd is None or not self.own_free:
                return False
            self.own_free = False
        os.write(self.write_fd, b"+")
        return True

    def reclaim(self):
        """Takes a slot back for the one lent; blocks until make has one free."""
        with self.turn:
            ticket = self.next_ticket
            self.next_ticket += 1
            self.turn.wait_for(lambda: self.serving == ticket)
        try:
            while not (select.select([self.read_fd], [], [], 0.2)[0] and self.read_one()):
                pass
            with self.lock:
                self.own_free = True
        finally:
            with self.turn:
                self.serving += 1
                self.turn.notify_all()

    def read_one(self):
        try:
            return os.read(self.read_fd, 1)
        except (BlockingIOError, InterruptedError):
            return b""

    def run(self, function, *args):
        """function(*args) inside a slot."""
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)
