"""Job slots from GNU make's jobserver, so that the parallel runners under one make -jN share N."""

import contextlib
import os
import re
import select
import threading


class Slots:
    """One slot per running job. Under make -jN with a fifo jobserver a slot is make's own token,
    and the first one is the token that make gave this process. Elsewhere every slot is free, and
    the caller's own job count is the limit."""

    def __init__(self):
        self.fifo = None
        auth = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth:
            try:
                self.fifo = os.open(auth.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None
        self.own = threading.Lock()

    @property
    def shared(self):
        return self.fifo is not None

    @contextlib.contextmanager
    def slot(self):
        if self.fifo is None:
            yield
            return
        token = self.take()
        try:
            yield
        finally:
            if token is None:
                self.own.release()
            else:
                os.write(self.fifo, token)

    def take(self):
        # Poll, because our own token may come free while we wait for one of make's
        while True:
            if self.own.acquire(blocking=False):
                return None
            select.select([self.fifo], [], [], 0.5)
            try:
                token = os.read(self.fifo, 1)
            except BlockingIOError:
                continue
            if token:
                return token


SLOTS = Slots()
