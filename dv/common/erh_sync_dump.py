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


def burst_events(events, cursor):
    """Symbol events of one burst from cursor on, up to its last symbol or its abort.

    Returns the symbol events, the abort event or None, and the cursor past them.
    """
    seen = []
    while cursor < len(events) and events[cursor][0] == "sym":
        seen.append(events[cursor])
        cursor += 1
        if seen[-1][1][4]:
            break
    abort = None
    if cursor < len(events) and events[cursor][0] == "abort" and not (seen and seen[-1][1][4]):
        abort = events[cursor]
        cursor += 1
    return seen, abort, cursor
