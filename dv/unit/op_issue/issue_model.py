# ============================================================================
# issue_model.py : issue rules of the slot-op pipeline
# ============================================================================

from collections import deque

# ----------------------------------------------------------------------------
# Rule constants
# ----------------------------------------------------------------------------

BG_SHARE = 4
REPLAY_CREDITS = 4
SPAWN_DEPTH = 16
HIGH_WATER = 6
# Cycles from an op's issue to its spawn entering op issue
SPAWN_DELAY = 7

KIND_HDR, KIND_ACK, KIND_RELEASE, KIND_SENT, KIND_POISON = 1, 2, 3, 4, 5
KIND_EXPIRE, KIND_CMD, KIND_WALK, KIND_REPLAY, KIND_PREL = 6, 7, 8, 9, 10


class Item:
    """One request of a source, named by its kind and an identifying value."""

    def __init__(self, kind, ident, group=0, park=False, side=None):
        self.kind = kind
        self.ident = ident
        self.group = group
        self.park = park
        self.side = side

    def key(self):
        return (self.kind, self.ident)

    def __repr__(self):
        return f"item(kind={self.kind} id={self.ident})"


class IssueModel:
    """Issue slot by issue slot, who gets the slot and what is queued.

    Inputs of a cycle are the heads offered by the sources (None when idle).
    The choice among the three side sources is left to the design and only
    checked for legality and fairness by the bench.
    """

    def __init__(self, spacing):
        self.spacing = spacing
        self.queue = deque()
        self.skipped = 0
        self.gap_turn = False
        self.class_last = False
        self.credits = 0
        self.last_issued = False
        self.most_queued = 0

    def decide(self, hdr, spawn, expire, cmd, replay, rend, gap):
        """Grants of one cycle, before the side push."""
        slot = self.spacing == 1 or not self.last_issued
        other_bg = cmd is not None or expire is not None
        bg = other_bg or gap
        force = bg and self.skipped == BG_SHARE - 1
        held = self.class_last and hdr is not None
        prel = rend is not None and rend.park and not held
        replay_ok = replay is not None and self.credits < REPLAY_CREDITS and not held

        choice = None
        if slot:
            if force:
                choice = "bg"
            elif prel:
                choice = "prel"
            elif replay_ok:
                choice = "replay"
            elif self.queue:
                choice = "spawn"
            elif hdr is not None:
                choice = "hdr"
            elif bg:
                choice = "bg"

        if choice == "bg":
            if gap and (self.gap_turn or not other_bg):
                choice = "gap"
            elif cmd is not None:
                choice = "cmd"
            else:
                choice = "expire"

        return dict(slot=slot, bg=bg, choice=choice,
                    rend_pop=rend is not None and (not rend.park or choice == "prel"),
                    side_open=spawn is None and len(self.queue) < HIGH_WATER)

    def commit(self, grant, hdr, spawn, expire, cmd, replay, rend, side_item):
        """Applies the grants of the cycle and returns the op issued next cycle."""
        choice = grant["choice"]
        issued = None
        if choice == "spawn":
            issued = self.queue.popleft()
        elif choice == "hdr":
            issued = hdr
        elif choice == "cmd":
            issued = cmd
        elif choice == "expire":
            issued = expire
        elif choice == "replay":
            issued = replay
        elif choice == "prel":
            issued = Item(KIND_PREL, rend.ident, rend.group)

        if spawn is not None:
            self.queue.append(spawn)
        elif side_item is not None:
            self.queue.append(side_item)
        self.most_queued = max(self.most_queued, len(self.queue))

        self.credits += int(choice == "replay") - int(grant["rend_pop"])
        if grant["slot"]:
            if choice is not None:
                self.class_last = choice in ("prel", "replay")
            if choice in ("gap", "cmd", "expire") or not grant["bg"]:
                self.skipped = 0
            elif choice is not None:
                self.skipped += 1
        if choice in ("gap", "cmd", "expire"):
            self.gap_turn = choice != "gap"
        self.last_issued = issued is not None
        return issued
