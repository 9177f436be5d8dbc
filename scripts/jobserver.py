# =============================================================================
# jobserver.py: job slots shared with make -j, or a local count
# =============================================================================

import os
import re
import select
import threading


class Slots:
    """Job slots of make's job server when make runs with -j, else a count.

    Under make the process already holds one implicit slot, which serves as
    its first job, and every further job reads a token from the server and
    writes the same token back when it ends.
    """

    def __init__(self, jobs):
        self.read_fd = self.write_fd = None
        self.lock = threading.Lock()
        self.implicit_free = True
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)
        if fifo and os.path.exists(fifo.group(1)):
            self.read_fd = self.write_fd = os.open(fifo.group(1), os.O_RDWR | os.O_NONBLOCK)
        elif pipe:
            try:
                os.fstat(int(pipe.group(1)))
                os.fstat(int(pipe.group(2)))
                self.read_fd, self.write_fd = int(pipe.group(1)), int(pipe.group(2))
            except OSError:
                pass
        self.local = threading.Semaphore(max(jobs, 1))

    @property
    def shared(self):
        return self.read_fd is not None

    def environment(self):
        # A make started without the server must not start a server of its own
        environment = dict(os.environ)
        if not self.shared:
            environment["MAKEFLAGS"] = re.sub(r"(^|\s)(-j\d*|--jobserver-\S+)", "",
                                              environment.get("MAKEFLAGS", ""))
        return environment

    def take(self):
        if not self.shared:
            self.local.acquire()
            return b""
        # The implicit slot can come back while the server is empty, so the
        # wait looks at it again every second
        while True:
            with self.lock:
                if self.implicit_free:
                    self.implicit_free = False
                    return None
            select.select([self.read_fd], [], [], 1.0)
            try:
                token = os.read(self.read_fd, 1)
            except (BlockingIOError, InterruptedError):
                continue
            if token:
                return token

    def give(self, token):
        if not self.shared:
            self.local.release()
        elif token is None:
            with self.lock:
                self.implicit_free = True
        else:
            os.write(self.write_fd, token)
