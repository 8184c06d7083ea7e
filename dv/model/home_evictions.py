from .home_messages import (
    GETM,
    GETS,
    PROBE_INV,
)
from .home_parts import (
    ACTIVE,
    WAY_EVICT,
    WAY_OPEN,
)


class EvictionChecks:
    """Attribution of probes to evictions, which the model sees only through their probes."""

    def _ambiguous(self, part):
        """Probes given to a transaction of their line that an eviction of the line, by a GET taken before it
        whose entry is not yet known, would have sent alike."""
        if self.acting or part.confirmed or not part.probe_only or part.tag is None or part.victim is not None \
                or not part.probes:
            return False
        number = self.set_of(part.line)
        return any(other.state == ACTIVE and other.kind in (GETS, GETM) and other.seq < part.seq
                   and not other.reply_sent and self.set_of(other.line) == number
                   and ((other.way == WAY_OPEN and other.tag in (None, part.tag)) or other.tentative)
                   for other in self._live_parts())

    def _confirm_lines(self, lines):
        """An event that needs a transaction of these lines to have ended: its probes were its own."""
        confirmed = False
        lines = set(lines)
        for part in self._live_parts():
            if not part.confirmed and part.line in lines and self._ambiguous(part):
                part.confirmed = True
                confirmed = True
        if confirmed:
            self._settle()
        return confirmed

    def _note_pressure(self, number):
        """Free ways of a set less the GETs that may still take one, kept over time: an eviction is legal
        only if the set may have been full while its GET could have started."""
        if self.acting:
            return
        open_parts = sum(1 for part in self._live_parts() if part.way == WAY_OPEN and self.set_of(part.line) == number)
        value = self._set_free_ways(number) - open_parts
        history = self.pressure.setdefault(number, [])
        history.append((self.cycle, value))
        if len(history) > 4096:
            del history[:2048]

    def _set_was_full(self, part):
        history = self.pressure.get(self.set_of(part.line), [])
        start = part.request.cycle - self.end_slack
        values = [value for cycle, value in history if cycle >= start]
        before = [value for cycle, value in history if cycle < start]
        if before:
            values.append(before[-1])
        return not values or min(values) <= 0

    def _find_probe(self, message):
        header = message.header
        self.blocked_victim = None
        matches = []
        for part in self._live_parts():
            if part.state != ACTIVE:
                continue
            probe = part.probes.get(header.dest_tile)
            if probe is not None and probe.sent is None and probe.line == header.target \
                    and probe.kind == header.kind and (part.tag is None or part.tag == header.home_tag):
                matches.append((part.tag != header.home_tag, part.seq, part, probe))
        if matches:
            return min(matches, key=lambda item: item[:2])[2:]
        if header.kind == PROBE_INV and not self.acting:
            part, probe = self._bind_victim(message)
            if part is None:
                part, probe = self._reinterpret_as_victim(message)
            return part, probe
        return None, None

    def _reinterpret_as_victim(self, message):
        """Probes already given to a transaction of the line turn out to belong to an eviction of it: a
        probe of the same entry goes to a tile that the transaction does not probe. The transaction is then
        one that the home chained behind the eviction."""
        header = message.header
        for part in self._live_parts():
            if part.state == ACTIVE and part.line == header.target and part.tag == header.home_tag \
                    and part.probe_only and part.victim is None:
                evicting = self._probes_to_eviction(part, None, message)
                return evicting, evicting.probes[header.dest_tile]
        return None, None

    def _bind_victim(self, message):
        """A PROBE_INV of a line that no transaction of its own probes: the victim of an eviction."""
        header = message.header
        victim = header.target
        entry = self.dir_entries.get(victim)
        if entry is None:
            return None, None
        holders = {self.tile_number(index) for index in entry.holders()}
        if header.dest_tile not in holders:
            return None, None
        number = self.set_of(victim)
        candidates = [part for part in self._live_parts() if part.state == ACTIVE and part.kind in (GETS, GETM)
                      and self.set_of(part.line) == number
                      and ((part.way == WAY_OPEN and part.tag in (None, header.home_tag)) or part.tentative)]
        candidates.sort(key=lambda other: (other.tag != header.home_tag, other.way != WAY_OPEN, other.seq))
        for part in candidates:
            if self._victim_blocker(part, victim) is None and self._make_open(part, header.home_tag) \
                    and self._attach_victim(part, victim):
                return part, part.probes[header.dest_tile]
        return None, None

    def _victim_blocker(self, part, victim):
        for other in self.chains.get(victim, ()):
            if other.seq < part.seq or other.observed:
                self.blocked_victim = f"{part} would evict {victim:#x}, which {other} holds busy"
                return other
        return None

    def _attach_victim(self, part, victim):
        """Makes victim the line that part evicts, if no transaction holds it busy."""
        entry = self.dir_entries[victim]
        chain = self.chains.setdefault(victim, [])
        blocking = [other for other in chain if other.seq < part.seq or other.observed]
        if blocking:
            self.blocked_victim = f"{part} would evict {victim:#x}, which {blocking[0]} holds busy"
            return False
        if not self._set_was_full(part):
            self.blocked_victim = f"{part} would evict {victim:#x} while its set had a free way"
            return False
        for other in chain:
            self._unstart(other)
        chain.insert(0, part)
        part.way = WAY_EVICT
        part.victim = victim
        part.victim_entry = entry
        self.count["COUNT_EVICTIONS"] += 1
        for index in sorted(entry.holders()):
            self._add_probe(part, index, PROBE_INV, victim)
        self._note_pressure(self.set_of(victim))
        return True

    def _probes_to_eviction(self, holder, evicting, message=None):
        """Moves the probes seen for holder (a transaction of their line) to an eviction of that line, by
        evicting, or by the GET that the next probe (message) shows."""
        victim = holder.line
        tag, gen = holder.tag, holder.gen
        sent = {tile: probe for tile, probe in holder.probes.items() if probe.sent is not None}
        write, write_error = holder.write, holder.write_error
        if holder.partial_failed:
            holder.request.failed = False
        del self.tags[tag]
        holder.tag = holder.gen = None
        self._unstart(holder)
        holder.observed = False
        if evicting is None:
            evicting, _ = self._bind_victim(message)
            if evicting is None:
                self.fail(f"probe {message} fits neither {holder} nor an eviction of its line")
        elif not self._attach_victim(evicting, victim):
            self.fail(f"the probes of {victim:#x} with entry {tag}.{gen} fit neither {holder} nor an eviction by "
                      f"{evicting}: {self.blocked_victim}")
        for tile, old in sent.items():
            new = evicting.probes.get(tile)
            if new is None:
                self.fail(f"probe of {victim:#x} to tile {tile} fits neither {holder} nor {evicting}")
            for name in ("sent", "answered", "kept", "dirty", "data", "word_poison", "incarnation"):
                setattr(new, name, getattr(old, name))
        if evicting.tag is None:
            self._bind(evicting, tag, gen)
            evicting.tentative = True
        evicting.observed = True
        if evicting.probes_resolved():
            self._probes_done(evicting)
        if write in ("issued", "done"):
            # the dirty answer's write is the victim's write
            evicting.write, evicting.write_error = write, write_error
            for access in self.outstanding.values():
                access.owners = [evicting if owner is holder else owner for owner in access.owners]
        return evicting

    def _settle_eviction_tag(self, part, header):
        """A victim's first probe names its entry, but when several GETs of one set evict at once, or a
        transaction of the victim line probes the same tiles, the model may have given the probes to the
        wrong one. A DATA's home_tag tells them apart."""
        tag = header.home_tag
        if part.tag == tag:
            return
        same_set = self.set_of(part.line)
        holder = self.tags.get(tag)
        if holder is not None and holder is not part and holder.tentative and self.set_of(holder.line) == same_set \
                and (part.tentative or (part.tag is None and part.way == WAY_OPEN)):
            self._swap_eviction(holder, part)
            return
        if part.tentative:
            for other in self._live_parts():
                if other is not part and other.kind in (GETS, GETM) and other.state == ACTIVE \
                        and other.way == WAY_OPEN and other.tag is None and self.set_of(other.line) == same_set:
                    self._swap_eviction(part, other)
                    break
            else:
                return
        if holder is not None and holder is not part and holder.probe_only and not holder.confirmed \
                and holder.victim is None \
                and holder.state == ACTIVE and part.way == WAY_OPEN and part.victim is None and part.tag is None \
                and self.set_of(holder.line) == same_set:
            self.blocked_victim = None
            self._probes_to_eviction(holder, part)

    def _swap_eviction(self, first, second):
        chains = {}
        for part in (first, second):
            if part.victim is not None:
                chain = self.chains[part.victim]
                chains[part.victim] = (chain, chain.index(part))
        for name in self.EVICTION_FIELDS:
            value = getattr(first, name)
            setattr(first, name, getattr(second, name))
            setattr(second, name, value)
        for victim, (chain, index) in chains.items():
            chain[index] = first if chain[index] is second else second
        for part in (first, second):
            if part.tag is not None:
                self.tags[part.tag] = part
            if part.victim is not None:
                part.observed = True
        victims = {first.victim, second.victim} - {None}
        for access in self.outstanding.values():
            if access.write and set(access.lines) & victims:
                access.owners = [second if owner is first else first if owner is second else owner
                                 for owner in access.owners]

    @staticmethod
    def _unstart(part):
        if part.state == ACTIVE:
            request, line, index, tag, gen = part.request, part.line, part.index, part.tag, part.gen
            part.__init__(request, line, index)
            part.tag, part.gen = tag, gen

    def _write_as_victim(self, line):
        """A single-line write of a line whose probes the model gave to a transaction of that line, which
        would not write it so: the probes were an eviction's."""
        number = self.set_of(line)
        for holder in self._live_parts():
            if holder.state != ACTIVE or holder.line != line or not holder.probe_only or holder.victim is not None \
                    or holder.tag is None or not holder.probes_resolved() or holder.taken_answer() is None \
                    or holder.write is not None or holder.confirmed:
                continue
            for evicting in sorted(self._live_parts(), key=lambda part: (part.tag is None, part.seq)):
                if evicting.state == ACTIVE and evicting.kind in (GETS, GETM) and self.set_of(evicting.line) == number \
                        and evicting.seq < holder.seq and self._make_open(evicting, holder.tag):
                    self._probes_to_eviction(holder, evicting)
                    return True
        return False

    def _make_open(self, part, tag):
        """Whether part can take an eviction with entry tag: it is a GET with no way yet, or its eviction is
        only tentatively its own and another such GET can take it over."""
        if part.way == WAY_OPEN and part.tag in (None, tag):
            return True
        if not part.tentative or part.way != WAY_EVICT:
            return False
        for other in self._live_parts():
            if other is not part and other.kind in (GETS, GETM) and other.state == ACTIVE and other.way == WAY_OPEN \
                    and other.tag is None and self.set_of(other.line) == self.set_of(part.line):
                self._swap_eviction(part, other)
                return part.tag in (None, tag)
        return False

    EVICTION_FIELDS = ("way", "victim", "victim_entry", "probes", "write", "write_plan", "tag", "gen", "tentative")
