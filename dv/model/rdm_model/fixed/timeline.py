from bisect import bisect_right

from . import channel_rx, shadow
from .channel_rx import D_APPLY, IDLE, REPORT_MARGIN, RETIRE_MARGIN, WAIT_IDLE, WAIT_INJECT

UNKNOWN = None
FOREVER = 1 << 62


class Group:
    """The commands that end in one APPLY marker, or in none before the input ends."""

    def __init__(self, first):
        self.first = first
        self.commands = []        # (n_c, kind)
        self.fields = None        # the set the marker applies
        self.park = None
        self.inject = None


class Timeline:
    """Apply state of one channel as host accesses see it, from a model run.

    commands are the accepted commands of the run, in stamp order, and result is the model's
    run of them. An access listed before sample t sees the channel after sample t - 1 was
    accepted. A state that depends on a latency that the specification leaves open is
    UNKNOWN: the first REPORT_MARGIN samples after a park, the retirement of a marker within
    margin samples of its injection, and the samples next to a command.
    """

    def __init__(self, commands, result, margin=RETIRE_MARGIN):
        self.margin = margin
        self.groups = []
        self.injections = [n_i for n_i, _, _ in result.injections]
        parks = sorted(result.parks)
        injections = list(result.injections)
        pending = list(commands)
        for n_i, fields, flush in injections:
            group = Group(pending[0][0])
            while pending and pending[0][0] <= n_i:
                group.commands.append(pending[0][:2])
                pending.pop(0)
            group.fields = fields
            group.inject = n_i
            if n_i != group.commands[-1][0]:
                group.park = n_i - D_APPLY
            self.groups.append(group)
        if pending:
            group = Group(pending[0][0])
            group.commands = [command[:2] for command in pending]
            group.fields = channel_rx._fields(pending[0][2])
            later = [p for p in parks if p >= group.first]
            group.park = later[0] if later else None
            self.groups.append(group)

        # intervals of known state, (first, last, state, pending set) with t inclusive
        self.intervals = []
        for group in self.groups:
            s = group.first
            self._add(s, s + 1, UNKNOWN)
            flush_at = next((n for n, kind in group.commands[1:] if kind == "FLUSH"), None)
            if group.inject is not None and group.park is None:
                if flush_at is not None:
                    self._add(s + 2, flush_at - 2, WAIT_IDLE, group.fields)
                    self._add(flush_at - 1, flush_at + self.margin, UNKNOWN)
                else:
                    self._add(s + 2, group.inject + self.margin, UNKNOWN)
                continue
            park = group.park if group.park is not None else FOREVER
            self._add(s + 2, park, WAIT_IDLE, group.fields)
            if group.park is None:
                continue
            inject = group.inject if group.inject is not None else FOREVER
            self._add(park + 1, park + REPORT_MARGIN - 1, UNKNOWN)
            self._add(park + REPORT_MARGIN, inject, WAIT_INJECT, group.fields)
            if group.inject is not None:
                self._add(inject + 1, inject + self.margin, UNKNOWN)
        self.starts = [first for first, _, _, _ in self.intervals]
        self.active_changes = [n_i for n_i, _, _ in injections]
        self.active_sets = [fields for _, fields, _ in injections]

    def _add(self, first, last, state, pending=None):
        if last >= first:
            self.intervals.append((first, last, state, pending))

    def _interval(self, t):
        index = bisect_right(self.starts, t) - 1
        if index >= 0:
            first, last, state, pending = self.intervals[index]
            if t <= last:
                return state, pending
        return IDLE, None

    def state(self, t):
        return self._interval(t)[0]

    def pending(self, t):
        """The set of the open apply at t, or None in IDLE."""
        return self._interval(t)[1]

    def active(self, t):
        """The active set that an access before sample t sees, or UNKNOWN near a marker."""
        index = bisect_right(self.active_changes, t - 1) - 1
        for n_i in self.active_changes[max(index, 0):index + 2]:
            if n_i <= t <= n_i + self.margin:
                return UNKNOWN
        return dict(shadow.DISABLED) if index < 0 else self.active_sets[index]

    def retire_windows(self):
        """Markers as (n_i, n_i + margin): each retires after sample n_i and by the end."""
        return [(n_i, n_i + self.margin) for n_i in self.injections]

    def charge(self, t, measure):
        """Rate units or quota that admission charges the channel at t, ignoring held pages."""
        state, pending = self._interval(t)
        active = self.active(t)
        if state is UNKNOWN or active is UNKNOWN:
            return UNKNOWN
        value = measure(active)
        if state != IDLE and pending is not None:
            value = max(value, measure(pending))
        return value
