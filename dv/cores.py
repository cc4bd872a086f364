"""Processor slots shared by the stages of one CI run"""
import os
import socket

# Set by dv/ci.py for the stages it starts
ADDRESS = os.environ.get("XT_CORES")
PRIORITY = int(os.environ.get("XT_CORES_PRIORITY", "0"))

# Seconds of the stages that wait for this one, added to every request of its own
TAIL = float(os.environ.get("XT_CORES_TAIL", "0"))


def take(count, seconds=0.0):
    """Wait for count slots of the CI run and return a handle for them, or None outside a CI run.

    The run serves the longest work first, whatever its stage, so seconds gives the processor seconds
    of the work that the slots start, its own run and what must follow it. The slots stay taken while
    the handle is open, so a process that dies gives them back.
    """
    if not ADDRESS:
        return None
    handle = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
    handle.connect(ADDRESS)
    handle.sendall(b"%d %d %.0f\n" % (count, PRIORITY, seconds + TAIL))
    reply = b""
    while not reply.endswith(b"\n"):
        chunk = handle.recv(16)
        if not chunk:
            break
        reply += chunk
    if reply.strip() != b"ok":
        handle.close()
        raise RuntimeError("slot broker refused %d slots: %r" % (count, reply))
    return handle


def give(handle):
    if handle is not None:
        handle.close()
