"""The lock that gives one run of a test runner its build folder alone."""
import fcntl
import os
import sys


def hold_build_folder(build_dir, runner):
    """Takes the build folder for this run alone. Two runs in one folder would
    write the same logs and pcaps, and a pcap that two simulations write at once
    gets runs of zero bytes where one of them truncated it under the other."""
    handle = open(os.path.join(build_dir, "runner.lock"), "a+")
    try:
        fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except BlockingIOError:
        handle.seek(0)
        holder = handle.read().strip() or "another run"
        sys.exit(f"{build_dir} is held by {holder}, so give this run another --build")
    handle.seek(0)
    handle.truncate()
    handle.write(f"{runner} process {os.getpid()}\n")
    handle.flush()
    return handle
