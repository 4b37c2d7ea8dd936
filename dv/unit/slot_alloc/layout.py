# ============================================================================
# layout.py : packed struct layouts of the stage A interface
# ============================================================================

# Fields are listed first to last as declared in the package, so the first
# field holds the most significant bits.

GROUP_CFG = [
    ("epoch", 16),
    ("children", 7),
    ("window_log2", 3),
    ("is_root", 1),
    ("parent_port", 8),
    ("up_child", 6),
    ("mcast_group", 16),
    ("acc_timeout", 16),
    ("wait_timeout", 16),
    ("resend_interval", 16),
    ("child_order", 1),
]

HDR_REQ = [
    ("stream", 1),
    ("group", 10),
    ("epoch", 16),
    ("seq", 32),
    ("child", 8),
    ("opcode", 2),
    ("dtype", 3),
    ("result", 1),
    ("retransmit", 1),
    ("src_port", 8),
    ("length", 11),
    ("last_row", 4),
]

SLOT_REF = [
    ("slot", 10),
    ("gen", 8),
    ("child", 6),
    ("mark", 3),
    ("reason", 8),
]

CMD_REQ = [
    ("cmd", 3),
    ("tag", 8),
    ("cfg", GROUP_CFG),
    ("quota", 11),
    ("walk", 1),
    ("pos", 4),
    ("copy", 1),
    ("last", 1),
]

OP = [
    ("kind", 4),
    ("group", 10),
    ("hdr", HDR_REQ),
    ("target", SLOT_REF),
    ("cmd", CMD_REQ),
]

G2A = [
    ("op", OP),
    ("cfg0", GROUP_CFG),
    ("cfg1", GROUP_CFG),
    ("newest_valid", 1),
    ("newest_seq", 32),
]

A2T = [
    ("op", OP),
    ("cfg", GROUP_CFG),
    ("drop", 5),
    ("slot_valid", 1),
    ("alloc_new", 1),
    ("slot", 10),
    ("gen", 8),
    ("ack_valid", 1),
    ("ack_slot", 10),
    ("ack_gen", 8),
    ("late_mark", 3),
    ("co_verdict", 3),
    ("co_overwrite", 1),
    ("co_complete", 1),
    ("co_replay_next", 1),
    ("park_valid", 1),
    ("park_slot", 10),
    ("park_gen", 8),
]

CMD_RSP = [
    ("group", 10),
    ("cmd", 3),
    ("tag", 8),
    ("status", 4),
    ("used_zero", 1),
    ("walk", 1),
    ("walk_last", 1),
    ("is_walk", 1),
]


def width(layout):
    return sum(w if isinstance(w, int) else width(w) for _, w in layout)


def pack(layout, values):
    """Packs a nested dict; missing fields are zero."""
    word = 0
    for name, w in layout:
        if isinstance(w, int):
            value = values.get(name, 0) if values else 0
            assert 0 <= value < (1 << w), f"{name}={value} does not fit {w} bits"
            word = (word << w) | value
        else:
            sub = width(w)
            word = (word << sub) | pack(w, values.get(name) if values else None)
    return word


def unpack(layout, word):
    out = {}
    for name, w in reversed(layout):
        if isinstance(w, int):
            out[name] = word & ((1 << w) - 1)
            word >>= w
        else:
            sub = width(w)
            out[name] = unpack(w, word & ((1 << sub) - 1))
            word >>= sub
    return out
