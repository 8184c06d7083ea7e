"""Make job server shared by the C++ builds of parallel test workers or mutant runs."""

import os
import tempfile
from pathlib import Path


def start(jobs):
    """Open a job server with the given number of jobs and name it in MAKEFLAGS, unless make runs one."""
    if "--jobserver-auth" in os.environ.get("MAKEFLAGS", ""):
        return None
    fifo = Path(tempfile.mkdtemp()) / "jobs"
    os.mkfifo(fifo)
    # Held open until stop, so the tokens stay in the pipe
    handle = os.open(fifo, os.O_RDWR)
    os.write(handle, b"+" * (jobs - 1))
    os.environ["MAKEFLAGS"] = f" -j{jobs} --jobserver-auth=fifo:{fifo}"
    return fifo, handle


def stop(server):
    if server:
        fifo, handle = server
        os.close(handle)
        fifo.unlink()
        fifo.parent.rmdir()
