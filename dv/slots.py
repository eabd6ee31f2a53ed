"""Job slots shared with make through its jobserver."""

import atexit
import os
import re
import select
import threading
import time

JOBSERVER_FLAG = re.compile(r"(?:^|\s)(?:-j\d*|--jobserver-(?:auth|fds)=\S+)(?=\s|$)")


def jobserver_files(makeflags):
    """Return (read, write) descriptors of make's jobserver, or None when there is none."""
    auth = None
    for word in makeflags.split():
        if word == "--":
            break
        if word.startswith(("--jobserver-auth=", "--jobserver-fds=")):
            auth = word.split("=", 1)[1]
    if not auth:
        return None
    try:
        if auth.startswith("fifo:"):
            handle = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
            return handle, handle

        # Opening the pipe again gives this process its own non-blocking reads, because the
        # descriptors that make passes are shared with make and must stay blocking.
        read_fd, write_fd = (int(number) for number in auth.split(","))
        os.fstat(write_fd)
        return os.open(f"/proc/self/fd/{read_fd}", os.O_RDONLY | os.O_NONBLOCK), write_fd
    except (OSError, ValueError):
        return None


def child_env(env):
    """Drop the jobserver from MAKEFLAGS, so that a job's own tools keep their usual job counts."""
    env = dict(env)
    if "MAKEFLAGS" in env:
        env["MAKEFLAGS"] = JOBSERVER_FLAG.sub("", env["MAKEFLAGS"]).strip()
    return env


class Slots:
    """At most `jobs` slots, taken from make's jobserver when make runs this process.

    Under make -jN the first slot is the one make gave this process, and every further slot
    is a token read from the jobserver and written back when its job ends. The other recipes
    of the same make take from the same tokens, so all of them together stay at N jobs.
    Without a jobserver the process has `jobs` slots of its own.
    """

    def __init__(self, jobs):
        self.limit = max(1, jobs)
        self.lock = threading.Condition()
        self.used = 0
        self.own_free = True
        self.tokens = []
        self.files = jobserver_files(os.environ.get("MAKEFLAGS", ""))
        atexit.register(self.close)

    @property
    def shared(self):
        return self.files is not None

    def _take_one(self):
        """Take one slot without waiting; return True when one was taken. Call under the lock."""
        if self.used >= self.limit:
            return False
        if not self.shared:
            self.used += 1
            return True
        if self.own_free:
            self.own_free = False
            self.used += 1
            return True
        try:
            token = os.read(self.files[0], 1)
        except BlockingIOError:
            return False
        if not token:
            return False
        self.tokens.append(token)
        self.used += 1
        return True

    def try_take(self, count, minimum=None):
        """Take up to `count` slots without waiting, or none when fewer than `minimum` are free.

        Return the number taken.
        """
        minimum = count if minimum is None else minimum
        with self.lock:
            taken = 0
            while taken < count and self._take_one():
                taken += 1
            if taken < minimum:
                self._give(taken)
                taken = 0
            return taken

    def take(self):
        """Wait for one slot."""
        while not self.try_take(1):
            self.wait(0.5)

    def wait(self, timeout):
        """Wait until a slot may be free or `timeout` seconds have passed."""
        with self.lock:
            if self.used >= self.limit or not self.shared:
                self.lock.wait(timeout)
                return
        select.select([self.files[0]], [], [], timeout)
        time.sleep(0.05)

    def give(self, count=1):
        with self.lock:
            self._give(count)

    def _give(self, count):
        for _ in range(count):
            self.used -= 1
            if not self.shared:
                continue
            if self.tokens:
                os.write(self.files[1], self.tokens.pop())
            else:
                self.own_free = True
        self.lock.notify_all()

    def close(self):
        """Give make back every token still held, as after a crash."""
        with self.lock:
            while self.tokens:
                os.write(self.files[1], self.tokens.pop())
