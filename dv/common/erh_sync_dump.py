"""Synchronizer lines of the dump files written through erh_sync_dump.svh."""


def sync_event(words):
    """Event of one split dump line, or None when it is not a synchronizer line.

    A symbol is ("sym", [kind, i, q, first, last], desc), an abort ("abort", None, desc)
    and a drop ("drop", slot, None).
    """
    if words[0] == "sym" and len(words) == 7:
        return ("sym", [int(w) for w in words[1:6]], int(words[6], 16))
    if words[0] == "abort" and len(words) == 2:
        return ("abort", None, int(words[1], 16))
    if words[0] == "drop" and len(words) == 2:
        return ("drop", int(words[1]), None)
    return None
