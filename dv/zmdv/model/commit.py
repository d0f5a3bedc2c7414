"""Committed fields as seen by one unit (zm_commit_stage)."""


class CommitStage:
    """Active copy of one unit's committed fields.

    The value switches on the valid beat that carries the token at the unit
    input, so a model calls beat() once per valid input beat before using
    the fields of that beat.
    """

    def __init__(self, reset):
        self.reset_values = dict(reset)
        self.active = dict(reset)

    def reset(self):
        self.active = dict(self.reset_values)

    def beat(self, token, pending):
        if token:
            for name in self.active:
                self.active[name] = int(pending[name])
        return self.active

    def __getitem__(self, name):
        return self.active[name]
