"""Global translations shared within one address space"""

from bisect import bisect_right

from .memory import BEFORE_TIME
from .refmodel import AcceptanceModel, _Explorer, fence_covers_use


class SpaceHistory:
    """The SPACE field of every hart over time. A value written at cycle c holds for misses from c on."""

    def __init__(self, harts):
        self.harts = harts
        self.changes = {hart: [(BEFORE_TIME, hart)] for hart in range(harts)}

    def write(self, cycle, values):
        for hart in range(self.harts):
            value = values[hart] if hart < len(values) else 0
            if self.changes[hart][-1][1] != value:
                self.changes[hart].append((cycle, value))

    def reset(self, cycle):
        for hart in range(self.harts):
            self.changes[hart].append((cycle, hart))

    def between(self, hart, first, last):
        """Return every value the hart held at some cycle in [first, last]."""
        changes = self.changes[hart]
        index = max(bisect_right([start for start, _ in changes], first) - 1, 0)
        values = {changes[index][1]}
        for start, value in changes[index + 1:]:
            if start > last:
                break
            values.add(value)
        return values


class SharedSpaceModel(AcceptanceModel):
    """Acceptance model that also lets a global entry made by another hart of the same SPACE serve a request.

    The slice's L2 and walk caches are shared by every hart with one SPACE value, and a global
    entry matches every ASID, so a request can be answered from a global walk made under another
    hart's context of the same modes and VMID. Such a walk is legal when it is legal under the
    fences that reach the requesting hart, and the donor hart held its context, and a SPACE value
    the requesting hart also held, at some cycle after the last of those fences that covers it.
    """

    def __init__(self, memory, contexts, fences, spaces, deny=None):
        super().__init__(memory, contexts, fences, deny)
        self.spaces = spaces
        self.shared_accepts = 0

    def walks(self, hart, request, accept_cycle, response_cycle):
        return (super().walks(hart, request, accept_cycle, response_cycle)
                + self.shared_walks(hart, request, accept_cycle, response_cycle))

    def check(self, hart, request, accept_cycle, response_cycle, observed):
        # Try the other harts only when the hart's own contexts do not explain the response
        outcomes = {walk.outcome for walk in super().walks(hart, request, accept_cycle, response_cycle)}
        if observed not in outcomes:
            outcomes |= {walk.outcome for walk in self.shared_walks(hart, request, accept_cycle, response_cycle)}
            self.shared_accepts += int(observed in outcomes)
        return observed in outcomes, outcomes

    def shared_walks(self, hart, request, accept_cycle, response_cycle):
        """Return the legal global walks made under the contexts of other harts of the same SPACE."""
        fences = self.fences.reaching(hart, response_cycle)
        reset = self.fences.last_reset(response_cycle)
        current = self.contexts[hart].between(accept_cycle, response_cycle)
        own_spaces = self.spaces.between(hart, accept_cycle, response_cycle)
        legal = []
        explored = {}
        for donor_hart, history in self.contexts.items():
            if donor_hart == hart or not own_spaces & self.spaces.between(donor_hart, reset, response_cycle):
                continue
            for donor in history.between(reset, response_cycle):
                if not any(self._same_space(donor, context, request.virt) for context in current):
                    continue

                # Walk each donor context once, then judge it per donor hart
                if donor not in explored:
                    floor = self._floors(fences, request.virt, donor, reset)

                    def candidates(pa, stage, floor=floor):
                        return self.memory.versions_between(pa, floor[stage], response_cycle)

                    explored[donor] = [
                        walk for walk in _Explorer(candidates).run(request, donor, self.deny)
                        if walk.global_mapping and not walk.outcome.fault
                        and self._legal(walk, fences, hart, request, donor, response_cycle, reset)]
                for walk in explored[donor]:
                    start = next((fence.accept_cycle for fence in reversed(fences) for use in walk.uses
                                  if fence_covers_use(fence, hart, request.virt, donor, use, True)), reset)
                    start = max(start, reset)
                    if not history.held(donor, start, response_cycle):
                        continue
                    if own_spaces & self.spaces.between(donor_hart, start, response_cycle):
                        legal.append(walk)
        return legal
