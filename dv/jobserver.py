# Make jobserver client

import atexit
import contextlib
import os
import re
import select
import shutil
import stat
import tempfile
import threading


def is_pipe(fd):
    try:
        return stat.S_ISFIFO(os.fstat(fd).st_mode)
    except OSError:
        return False


class Jobserver:
    """Job slots shared with the make that started the script, so that runners that make -j starts side by side
    keep to one job count. A job takes a token from make's jobserver and gives it back when it ends, and one job at
    a time runs on the token that make holds for the script. Started without a parallel make, the script serves
    its own slots (see serve)."""

    def __init__(self):
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        self.read = self.write = self.fifo = None
        self.fds = ()
        if fifo and os.path.exists(fifo.group(1)):
            self.fifo = fifo.group(1)
            self.read = self.write = os.open(self.fifo, os.O_RDWR | os.O_NONBLOCK)
        elif pipe and all(is_pipe(int(fd)) for fd in pipe.groups()):
            # Read through a descriptor of our own, as a non-blocking read end shared with make would stall make
            self.fds = tuple(int(fd) for fd in pipe.groups())
            self.write = self.fds[1]
            self.read = os.open(f"/proc/self/fd/{self.fds[0]}", os.O_RDONLY | os.O_NONBLOCK)
        self.own = threading.Lock()

    @property
    def active(self):
        return self.read is not None

    def serve(self, count):
        """Without a jobserver from make, start one of our own with count slots, so that the model compiles and
        the runners started by this script draw from the same slots as its own jobs."""
        if self.active:
            return
        folder = tempfile.mkdtemp(prefix="sng-jobs-")
        atexit.register(shutil.rmtree, folder, ignore_errors=True)
        self.fifo = os.path.join(folder, "fifo")
        os.mkfifo(self.fifo)
        self.read = self.write = os.open(self.fifo, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.write, b"+" * (max(count, 1) - 1))
        os.environ["MAKEFLAGS"] = f"-j{max(count, 1)} --jobserver-auth=fifo:{self.fifo}"

    def take(self):
        while True:
            if self.own.acquire(blocking=False):
                return None
            # Poll so that a waiting job also sees the script's own token come free
            if select.select([self.read], [], [], 1)[0]:
                try:
                    token = os.read(self.read, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token is None:
            self.own.release()
        else:
            os.write(self.write, token)

    @contextlib.contextmanager
    def slot(self):
        if not self.active:
            yield
            return
        token = self.take()
        try:
            yield
        finally:
            self.give(token)
