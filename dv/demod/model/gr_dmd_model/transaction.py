from collections import defaultdict, namedtuple
from dataclasses import dataclass, field

import numpy as np

from . import regs
from .demap import BITS_PER_SYMBOL, pack_beats
from .mf import MF_DELAY, matched_filter
from .records import PlanEntry, Settings

# TIMING ALLOWANCES
#
# The specification fixes the order of a burst's steps but leaves their latency to the design.
# An outcome that depends on when a step happens is predicted only when the stimulus keeps it
# clear of these allowances. Every other outcome becomes a list of alternatives, any of which
# the scoreboard accepts.

HEAD_LATENCY = 32  # from the event that makes an entry the head to its LATE check
REQUEST_LATENCY = 32  # from the input sample that completes a region to its request
ACQ_SERVICE = 144  # one search at the largest window and preamble, with its hand-shakes
EVENT_LATENCY = 32  # from a CARRIER_EN write or an offending sample to its effect
CLOSE_SLACK = 2_000  # from a burst's last input sample to its close, without back-pressure
LATE_BEHIND = 480  # samples between a region's start and the counter at the search
RATE_GAP = 8  # cycles between two samples of one carrier
INTERP_MARGIN = 8  # filtered samples past a symbol centre that its interpolation may use

Beat = namedtuple("Beat", "data keep tid user last")

SOB = 1 << 8


def burst_beats(soft, carrier, tag):
    """Beats of a burst's soft values, TUSER[8] on the first and TLAST on the last."""
    lanes, keep = pack_beats(soft)
    beats = []
    for index in range(len(keep)):
        word = 0
        for k, value in enumerate(lanes[index].tolist()):
            word |= (int(value) & 0xFF) << (8 * k)
        user = (tag & 0xFF) | (SOB if index == 0 else 0)
        beats.append(Beat(word, int(keep[index]), carrier, user, index == len(keep) - 1))
    return beats


def closing_beat(carrier, tag):
    """The beat that closes a burst ending early after some of its beats left."""
    return Beat(0, 0, carrier, tag & 0xFF, True)


def delivered_symbols(full_beats, modulation):
    """Data symbols whose values entered the FIFO in full beats ahead of a closing beat.

    A symbol whose values straddle the dropped partial beat does not count (8PSK only).
    """
    return (8 * full_beats) // BITS_PER_SYMBOL[modulation]


def wrap_delta(value, reference, width):
    """value - reference in half-range arithmetic of width bits."""
    mask = (1 << width) - 1
    delta = (value - reference) & mask
    return delta - (1 << width) if delta >= (1 << (width - 1)) else delta


# OUTCOMES

@dataclass
class Outcome:
    """One acceptable completion of an entry.

    output: "full" (every beat of soft), "none", or "early" (a prefix of full beats of soft,
    then a closing beat when the prefix is not empty). words: the expected status words;
    with output "early" the symbols field follows the beats that left. checked_values: the
    number of soft values that must match (the rest of the prefix is unspecified), None for
    all. unspecified: the carrier's filtered values are not specified, so only the structure
    of the beats and the tag and carrier of the status are checked.
    """

    result: int
    words: tuple
    output: str = "none"
    beats: list = field(default_factory=list)
    modulation: int = 0
    checked_values: int = None
    unspecified: bool = False
    note: str = ""

    @property
    def name(self):
        return regs.RESULT_NAMES[self.result]


@dataclass
class EntryRecord:
    """A push and everything the model decided about it."""

    cycle: int
    fields: dict
    segments: int
    legal: bool
    accepted: bool = True
    index: int = 0  # push order among the taken pushes of its carrier
    settings: Settings = None
    noise_floor: int = None  # held floor at the push, None while averaging
    centre_abs: int = None  # filtered index c as a count of the carrier's samples
    outcomes: list = field(default_factory=list)
    burst: object = None  # the DSP model's BurstResult for a legal entry
    times: dict = field(default_factory=dict)

    @property
    def carrier(self):
        return self.fields["carrier"]

    @property
    def tag(self):
        return self.fields["tag"]

    @property
    def preamble_symbols(self):
        return regs.SEGMENT_LEN * self.segments

    @property
    def has_output(self):
        return any(outcome.output != "none" for outcome in self.outcomes)

    def describe(self):
        f = self.fields
        return (f"carrier {f['carrier']} tag {f['tag']} start {f['start']} H {f['half_window']} "
                f"P {self.preamble_symbols} D {f['data_symbols']} mod {f['modulation']} "
                f"scale {f['llr_scale']} pushed at cycle {self.cycle}")


class AmbiguousStimulus(AssertionError):
    """The stimulus leaves an outcome to the design's timing where a test needs one answer."""


def legal_entry(fields, segments, cfg, enabled):
    return (fields["carrier"] < cfg.carriers and bool((enabled >> fields["carrier"]) & 1)
            and fields["half_window"] <= regs.HALF_WINDOW_MAX
            and regs.DATA_MIN <= fields["data_symbols"] <= regs.DATA_MAX
            and fields["modulation"] in BITS_PER_SYMBOL
            and regs.SEGMENTS_MIN <= segments <= regs.SEGMENTS_MAX)


# MODEL

class TransactionModel:
    """Transaction model of the demodulator over a recorded stimulus.

    The testbench reports every input sample it drives, every APB write and every push, each
    with its cycle. push() answers whether the push is taken. evaluate() then decides the
    outcome of every taken entry from the stimulus alone, calling the DSP model for the
    soft values and estimates of each burst.
    """

    def __init__(self, cfg, dsp=None):
        self.cfg = cfg
        if dsp is None:
            from . import burst as dsp
        self.dsp = dsp
        self.close_slack = CLOSE_SLACK
        self.reset(0)

    # recording

    def reset(self, cycle):
        """Everything starts over: reset clears every register, queue and counter."""
        self.reset_cycle = cycle
        self.regs = regs.RegisterModel(self.cfg)
        self.sample_cycles = [[] for _ in range(self.cfg.carriers)]
        self.sample_values = [[] for _ in range(self.cfg.carriers)]
        self.markers = [[] for _ in range(self.cfg.carriers)]
        self.entries = []
        self.enable_log = [(cycle, 0)]
        self.rate_clears = [[] for _ in range(self.cfg.carriers)]
        self.noise_writes = [[] for _ in range(self.cfg.carriers)]
        self.popped = [0] * regs.MAX_CARRIERS
        self.stalls = []  # (first, last) cycles with the output held back throughout
        self._filtered = {}
        self._cycle_arrays = {}
        self._evaluated = False

    def sample(self, cycle, carrier, i, q, marker=False):
        if carrier >= self.cfg.carriers:
            return
        self.sample_cycles[carrier].append(cycle)
        self.sample_values[carrier].append((i, q))
        if marker:
            self.markers[carrier].append(len(self.sample_cycles[carrier]) - 1)
        self._evaluated = False

    def write(self, cycle, addr, data, strb=0xF):
        """An APB write other than a push; returns the expected PSLVERR or None if dynamic."""
        addr &= 0xFFC
        error = self.regs.write(addr, data, strb)
        if error:
            return error
        if addr == regs.CARRIER_EN:
            self.enable_log.append((cycle, self.regs.carrier_enable))
        elif addr == regs.RATE_ERROR:
            for carrier in range(self.cfg.carriers):
                if (data >> carrier) & 1:
                    self.rate_clears[carrier].append(cycle)
        elif regs.NOISE_FLOOR <= addr < regs.NOISE_FLOOR + 4 * regs.MAX_CARRIERS:
            carrier = (addr - regs.NOISE_FLOOR) // 4
            if carrier < self.cfg.carriers:
                self.noise_writes[carrier].append((cycle, data))
        elif addr == regs.PLAN_PUSH:
            raise ValueError("pushes go through push()")
        return error

    def stall(self, first, last):
        """The testbench held TREADY low from cycle first to cycle last."""
        self.stalls.append((first, last))

    def popped_status(self, carrier):
        if carrier < regs.MAX_CARRIERS:
            self.popped[carrier] += 1

    # time base

    def cycle_array(self, carrier):
        """The carrier's sample cycles as an array, rebuilt only when samples were added."""
        cycles = self.sample_cycles[carrier]
        cached = self._cycle_arrays.get(carrier)
        if cached is None or len(cached) != len(cycles):
            cached = np.asarray(cycles, dtype=np.int64)
            self._cycle_arrays[carrier] = cached
        return cached

    def counter_at(self, carrier, cycle):
        """Samples of the carrier taken before the cycle (a count, not wrapped)."""
        return int(np.searchsorted(self.cycle_array(carrier), cycle, side="left"))

    def cycle_of(self, carrier, index):
        """Cycle in which sample index of the carrier is taken, None if not yet."""
        cycles = self.sample_cycles[carrier]
        return cycles[index] if 0 <= index < len(cycles) else None

    def absolute(self, carrier, value, cycle):
        """Count of the carrier's samples that an index of counter_width bits names."""
        now = self.counter_at(carrier, cycle)
        return now + wrap_delta(value, now, self.cfg.counter_width)

    def enabled_at(self, cycle):
        mask = 0
        for when, value in self.enable_log:
            if when <= cycle:
                mask = value
        return mask

    def disable_cycle(self, carrier, after):
        """First CARRIER_EN write at or after a cycle that clears the carrier, or None."""
        for when, value in self.enable_log:
            if when >= after and not (value >> carrier) & 1:
                return when
        return None

    def rate_error_sets(self, carrier):
        """Cycles of the samples that set the carrier's RATE_ERROR bit."""
        cycles = self.cycle_array(carrier)
        close = np.nonzero(np.diff(cycles) < RATE_GAP)[0] + 1
        return cycles[close].tolist()

    def rate_error_intervals(self, carrier):
        """(set, cleared) cycle pairs of the sticky bit, cleared None while it stays set."""
        intervals = []
        clears = sorted(self.rate_clears[carrier])
        for when in self.rate_error_sets(carrier):
            if intervals and (intervals[-1][1] is None or intervals[-1][1] > when):
                continue
            cleared = next((c for c in clears if c > when), None)
            intervals.append((when, cleared))
        return intervals

    def rate_error_bits(self, cycle):
        """Expected RATE_ERROR register some cycles after the given cycle."""
        bits = 0
        for carrier in range(self.cfg.carriers):
            for first, cleared in self.rate_error_intervals(carrier):
                if first <= cycle and (cleared is None or cleared > cycle):
                    bits |= 1 << carrier
        return bits

    def samples(self, carrier):
        values = self.sample_values[carrier]
        return np.asarray(values, dtype=np.int64).reshape(-1, 2)

    def filtered(self, carrier, settings):
        key = (carrier, len(self.sample_values[carrier]), tuple(settings.mf_coef),
               settings.mf_shift)
        if key not in self._filtered:
            self._filtered[key] = matched_filter(self.samples(carrier), settings.mf_coef,
                                                 settings.mf_shift)
        return self._filtered[key]

    def sf_count(self, carrier):
        """SF_COUNT: the index of the last marker sample."""
        if not self.markers[carrier]:
            return 0
        return self.markers[carrier][-1] & self.cfg.counter_mask

    def sample_count(self, carrier):
        return len(self.sample_cycles[carrier]) & self.cfg.counter_mask

    def settings(self):
        """The DSP model's settings from the registers written so far."""
        loops = self.regs.loop_shifts()
        return Settings(carrier_enable=self.regs.carrier_enable, mf_shift=self.regs.mf_shift,
                        mf_coef=[regs._signed16(value) for value in self.regs.mf_coef],
                        preamble_symbols=self.regs.preamble_symbols,
                        preamble_segments=self.regs.preamble_segments,
                        threshold=self.regs.values[regs.THRESHOLD],
                        noise_shift=self.regs.noise_shift,
                        noise_hold=self.regs.values[regs.NOISE_HOLD], **loops)

    # plan pushes

    def taken(self, carrier):
        return [entry for entry in self.entries if entry.accepted and entry.carrier == carrier]

    def surely_pending(self, entry, cycle):
        """The entry cannot have completed by the cycle."""
        if not entry.legal or entry.centre_abs is None:
            return False
        h = entry.fields["half_window"]
        region_start = entry.centre_abs - 2 * h - 4
        if self.counter_at(entry.carrier, cycle + EVENT_LATENCY) >= region_start:
            return False
        if self.disable_cycle(entry.carrier, entry.cycle) is not None:
            return False
        return not any(first <= cycle for first, _ in self.rate_error_intervals(entry.carrier))

    def may_end_at_head(self, entry):
        """The entry is illegal or its region had opened at its push (a LATE candidate)."""
        if not entry.legal or entry.centre_abs is None:
            return True
        region_start = entry.centre_abs - 2 * entry.fields["half_window"] - 4
        return region_start <= self.counter_at(entry.carrier, entry.cycle + 1)

    def surely_done(self, cycle):
        """Taken entries whose status has surely been posted by the cycle.

        Only entries that complete at the head (LATE, CONFIG_ERROR) are counted, each while
        the status FIFO surely has room for the block's own statuses, which leave one entry
        free: the entries counted before it plus every other unpopped entry stay below
        status_depth - 1.
        """
        for carrier in range(self.cfg.carriers):
            self._walk(carrier, [])
        taken = [entry for entry in self.entries if entry.accepted]
        candidates = sorted((entry for entry in taken
                             if entry.times.get("kind") in (["late"], ["config"])
                             and entry.times["head"][1] + HEAD_LATENCY < cycle),
                            key=lambda entry: entry.times["head"][1])
        others = len(taken) - len(candidates)
        room = set()
        for count, entry in enumerate(candidates):
            if count + others - sum(self.popped) < self.cfg.status_depth - 1:
                room.add(id(entry))

        # a status follows the statuses of the earlier entries of its carrier
        done = set()
        queues = defaultdict(list)
        for entry in taken:
            queues[min(entry.carrier, self.cfg.carriers)].append(entry)
        for key, entries in queues.items():
            popped = (self.popped[key] if key < self.cfg.carriers
                      else sum(self.popped[self.cfg.carriers:]))
            for entry in entries[popped:]:
                if id(entry) not in room:
                    break
                done.add(id(entry))
        return done

    def push(self, cycle):
        """A write to PLAN_PUSH at the cycle: True if taken, False if refused.

        Raises AmbiguousStimulus when the carrier's queue might or might not be full.
        """
        fields = self.regs.plan_fields
        carrier = fields["carrier"]
        segments = (self.regs.preamble_segments[fields["preamble"]]
                    if fields["preamble"] < regs.PREAMBLES else 0)
        legal = legal_entry(fields, segments, self.cfg, self.enabled_at(cycle))
        record = EntryRecord(cycle=cycle, fields=dict(fields), segments=segments, legal=legal,
                             settings=self.settings())
        if carrier >= self.cfg.carriers:
            # entries of carriers past the build's complete at once, from one queue of their own
            taken = [entry for entry in self.entries
                     if entry.accepted and entry.carrier >= self.cfg.carriers]
            popped = sum(self.popped[self.cfg.carriers:])
            done = self.surely_done(cycle)
            waiting = taken[popped:]
            open_count = sum(1 for entry in waiting if id(entry) not in done)
            record.accepted = open_count < self.cfg.plan_depth
            if not record.accepted:
                raise AmbiguousStimulus(
                    f"push at cycle {cycle}: the queue of carriers past the build may be full")
            record.times["head"] = (cycle, cycle)
            record.times["kind"] = ["config"]
        else:
            taken = self.taken(carrier)
            done = self.surely_done(cycle)
            waiting = [entry for entry in taken if entry.index >= self.popped[carrier]]
            unpopped = len(waiting)
            open_count = sum(1 for entry in waiting if id(entry) not in done)
            certain = sum(self.surely_pending(entry, cycle) for entry in waiting)
            if unpopped >= self.cfg.plan_depth and open_count < self.cfg.plan_depth:
                # completed entries whose statuses are in the FIFO no longer hold places
                unpopped = open_count
            if unpopped >= self.cfg.plan_depth and certain < self.cfg.plan_depth:
                raise AmbiguousStimulus(
                    f"push at cycle {cycle}: carrier {carrier} queue may or may not be full "
                    f"({unpopped} entries may be pending, {certain} surely pending)")
            record.accepted = unpopped < self.cfg.plan_depth
            record.index = len(taken)
            if legal:
                centre = (fields["start"] + MF_DELAY) & self.cfg.counter_mask
                record.centre_abs = self.absolute(carrier, centre, cycle)
                hold = (self.regs.values[regs.NOISE_HOLD] >> carrier) & 1
                writes = self.noise_writes[carrier]
                record.noise_floor = writes[-1][1] if hold and writes else None
        self.entries.append(record)
        self._evaluated = False
        return record.accepted

    def plan_level_bounds(self, carrier, cycle):
        taken = [entry for entry in self.taken(carrier) if entry.index >= self.popped[carrier]]
        return sum(self.surely_pending(entry, cycle) for entry in taken), len(taken)

    # outcomes

    def _status(self, entry, result, symbols=0, estimates=None):
        fields = {"tag": entry.tag, "carrier": entry.carrier, "result": result,
                  "symbols": symbols}
        if estimates is not None:
            fields.update(estimates)
        return regs.pack_status(**fields)

    def _estimates(self, burst, with_metric_only=False):
        if with_metric_only:
            return {"metric": int(burst.metric)}
        return {"timing": int(burst.timing), "freq": int(burst.freq),
                "amplitude": int(burst.amplitude), "phase": int(burst.phase),
                "metric": int(burst.metric)}

    def _burst(self, entry):
        """The DSP model's result for a legal entry, run to its last data symbol."""
        if entry.burst is None:
            settings = entry.settings
            plan = PlanEntry(start=entry.centre_abs - MF_DELAY, carrier=entry.carrier,
                             half_window=entry.fields["half_window"],
                             preamble=entry.fields["preamble"],
                             modulation=entry.fields["modulation"],
                             data_symbols=entry.fields["data_symbols"],
                             llr_scale=entry.fields["llr_scale"], tag=entry.tag)
            floor = entry.noise_floor
            if floor is None:
                floor = self.averaged_floor(entry)
            entry.burst = self.dsp.demodulate_burst(
                self.samples(entry.carrier), plan, settings, noise_floor=floor,
                filtered=self.filtered(entry.carrier, settings))
        return entry.burst

    def averaged_floor(self, entry):
        """Noise floor at the entry's search while the carrier averages it.

        Only tests that hold the floor predict detection exactly. Here the floor is the
        average over every sample up to the region's end that lies outside the extents of
        the carrier's taken entries, which is exact when each entry is pushed before its
        extent starts and the next extent starts after the previous entry closed.
        """
        from .acq import noise_floor_run
        settings = entry.settings
        filtered = self.filtered(entry.carrier, settings)
        h = entry.fields["half_window"]
        region_end = entry.centre_abs + 2 * h + 2 * entry.preamble_symbols + 3
        outside = np.ones(len(filtered), dtype=bool)
        for other in self.taken(entry.carrier):
            if other.legal and other.centre_abs is not None:
                oh = other.fields["half_window"]
                first = max(other.centre_abs - 2 * oh - 4, 0)
                last = (other.centre_abs + 2 * oh + 2 * other.preamble_symbols
                        + 2 * other.fields["data_symbols"] + 3)
                outside[first:last + 1] = False
        return int(noise_floor_run(filtered[:region_end + 1], outside[:region_end + 1],
                                   settings.noise_shift))

    def evaluate(self):
        """Decide the outcomes of every taken entry; returns the entries in push order."""
        if self._evaluated:
            return self.entries
        requests = []
        for carrier in range(self.cfg.carriers):
            self._walk(carrier, requests)
        self._queue_bounds(requests)
        for carrier in range(self.cfg.carriers):
            self._complete(carrier)
        for entry in self.entries:
            if entry.accepted and entry.carrier >= self.cfg.carriers:
                entry.outcomes = [Outcome(regs.CONFIG_ERROR,
                                          self._status(entry, regs.CONFIG_ERROR))]
        self._evaluated = True
        return self.entries

    def _walk(self, carrier, requests):
        """Head and request windows of each entry of a carrier, in push order."""
        release = None
        for entry in self.taken(carrier):
            times = entry.times
            times.clear()
            if release is None or release[1] + HEAD_LATENCY < entry.cycle:
                # head at its push: the samples taken are those up to the push's cycle
                times["head"] = (entry.cycle, entry.cycle)
                first = entry.cycle
            else:
                first = max(entry.cycle, release[0])
                times["head"] = (first, max(entry.cycle, release[1]) + HEAD_LATENCY)
            if not entry.legal:
                times["kind"] = ["config"]
                release = times["head"]
                continue
            h = entry.fields["half_window"]
            region_start = entry.centre_abs - 2 * h - 4
            region_end = entry.centre_abs + 2 * h + 2 * entry.preamble_symbols + 3
            start_cycle = self.cycle_of(carrier, region_start)
            kinds = []
            if first == float("inf"):
                times["kind"] = ["blocked"]
                times["request"] = None
                continue
            at_push = times["head"] == (entry.cycle, entry.cycle)
            if region_start < 0 or (start_cycle is not None and (
                    start_cycle < times["head"][0] or (at_push and start_cycle <= entry.cycle))):
                kinds.append("late")
            elif start_cycle is None or start_cycle > times["head"][1] or at_push:
                kinds.append("wait")
            else:
                kinds += ["late", "wait"]
            times["kind"] = kinds
            if "wait" in kinds:
                end_cycle = self.cycle_of(carrier, region_end | 1)
                if end_cycle is None:
                    times["request"] = None
                    stop = self._first_stop(carrier, entry.cycle)
                    release = ((stop, stop + EVENT_LATENCY) if stop is not None
                               else (float("inf"), float("inf")))
                else:
                    times["request"] = (end_cycle, end_cycle + REQUEST_LATENCY)
                    requests.append(entry)
                    release = times["request"]
                    if "late" in kinds:
                        release = (times["head"][0], release[1])
            else:
                release = times["head"]

    def _first_stop(self, carrier, after):
        """First cycle at or after a push in which a disable or a RATE_ERROR stops the carrier."""
        stops = [when for when in (self.disable_cycle(carrier, after),) if when is not None]
        stops += [max(first, after) for first, cleared in self.rate_error_intervals(carrier)
                  if cleared is None or cleared > after]
        return min(stops) if stops else None

    def _queue_bounds(self, requests):
        """Bounds of the cycle in which the acquisition engine takes each request."""
        ordered = sorted(requests, key=lambda entry: entry.times["request"][1])
        free = 0
        for entry in ordered:
            low, high = entry.times["request"]
            cutters = sum(1 for other in ordered
                          if other is not entry and other.times["request"][0] <= high
                          < other.times["request"][1])
            take = max(high, free) + ACQ_SERVICE * cutters
            free = take + ACQ_SERVICE
            entry.times["take"] = (low, take)

    def _complete(self, carrier):
        rate = self.rate_error_intervals(carrier)
        for entry in self.taken(carrier):
            outcomes = []
            disable = self.disable_cycle(carrier, entry.cycle + 1)
            for kind in entry.times["kind"]:
                outcomes += self._kind_outcomes(entry, kind, rate, disable)
            entry.outcomes = _unique(outcomes)

    def _interrupts(self, rate, disable, start, certain_end, possible_end):
        """RATE_ERROR and disable events that can end an entry in a stage.

        The stage runs from the cycle start; its normal end is not before certain_end and not
        after possible_end (None for never). Returns (rate event, disable event), each None or
        (cycle, certain), where certain means the event ends the entry in this stage.
        """
        def classify(cycle):
            if cycle is None:
                return None
            if possible_end is not None and cycle > possible_end + EVENT_LATENCY:
                return None
            return (cycle, cycle + EVENT_LATENCY < certain_end)

        rate_event = None
        for first, cleared in rate:
            if cleared is not None and cleared <= start:
                continue
            rate_event = classify(max(first, start))
            break
        return rate_event, classify(disable)

    def _unspecified(self, entry, rate):
        """The carrier's RATE_ERROR bit was set and cleared before the entry's head."""
        head = entry.times["head"][0]
        return any(cleared is not None and cleared <= head for _, cleared in rate)

    def _kind_outcomes(self, entry, kind, rate, disable):
        times = entry.times
        head_first, head_last = times["head"]
        early = []

        if self._unspecified(entry, rate):
            return [Outcome(regs.DETECTED, self._status(entry, regs.DETECTED), output="early",
                            unspecified=True, note="after a cleared RATE_ERROR")]

        if kind in ("config", "late"):
            result = regs.CONFIG_ERROR if kind == "config" else regs.LATE
            rate_event, disable_event = self._interrupts(rate, disable, entry.cycle, head_first,
                                                         head_last)
            outcomes = []
            certain = False
            stops = ((rate_event, regs.RATE_ERROR_RESULT), (disable_event, regs.ABORTED))
            for event, code in stops:
                if event is not None:
                    outcomes.append(Outcome(code, self._status(entry, code)))
                    certain = certain or event[1]
            if kind == "config":
                # an illegal entry ends as CONFIG_ERROR whatever else applies
                outcomes, certain = [], False
            if not certain:
                outcomes.append(Outcome(result, self._status(entry, result)))
            times["done"] = (head_first, head_last)
            return outcomes

        if kind == "blocked":
            rate_event, disable_event = self._interrupts(rate, disable, entry.cycle,
                                                         float("inf"), None)
            outcomes = [Outcome(code, self._status(entry, code))
                        for event, code in ((rate_event, regs.RATE_ERROR_RESULT),
                                            (disable_event, regs.ABORTED)) if event is not None]
            if not outcomes:
                outcomes = [Outcome(regs.DETECTED, self._status(entry, regs.DETECTED),
                                    output="never", note="a predecessor never completes")]
            return outcomes

        # a legal entry that waits for its region
        request = times.get("request")
        outcomes = []
        if request is None:
            # the region never completes, so only a stop can end the entry
            take_first = take_last = float("inf")
        else:
            take_first, take_last = times["take"]
            h = entry.fields["half_window"]
            region_start = entry.centre_abs - 2 * h - 4
            behind_first = self.counter_at(entry.carrier, take_first) - region_start
            behind_last = self.counter_at(entry.carrier, take_last + EVENT_LATENCY) - region_start
            if behind_last >= LATE_BEHIND:
                outcomes.append(Outcome(regs.LATE, self._status(entry, regs.LATE),
                                        note="region left the ring before the search"))
            if behind_first >= LATE_BEHIND:
                times["done"] = (take_first, take_last + ACQ_SERVICE)
                return outcomes

        # before the search
        rate_event, disable_event = self._interrupts(rate, disable, entry.cycle, take_first,
                                                     take_last + ACQ_SERVICE)
        stopped_before = False
        for event, code in ((rate_event, regs.RATE_ERROR_RESULT), (disable_event, regs.ABORTED)):
            if event is not None:
                outcomes.append(Outcome(code, self._status(entry, code)))
                stopped_before = stopped_before or event[1]
        if rate_event and rate_event[1] and disable_event and disable_event[1]:
            outcomes = [o for o in outcomes if o.result != regs.ABORTED or
                        disable_event[0] + EVENT_LATENCY < rate_event[0]]
        if stopped_before:
            times["done"] = (entry.cycle, take_first)
            return outcomes
        if request is None:
            return [Outcome(regs.DETECTED, self._status(entry, regs.DETECTED), output="never",
                            note="region never completed")]

        burst = self._burst(entry)
        estimates = self._estimates(burst)
        if burst.result == regs.MISSED:
            rate_event, disable_event = self._interrupts(rate, disable, take_first, take_first,
                                                         take_last + ACQ_SERVICE)
            for event, code in ((rate_event, regs.RATE_ERROR_RESULT),
                                (disable_event, regs.ABORTED)):
                if event is not None:
                    outcomes.append(Outcome(code, self._status(entry, code)))
            outcomes.append(Outcome(regs.MISSED, self._status(
                entry, regs.MISSED, estimates={"metric": int(burst.metric)})))
            times["done"] = (take_first, take_last + ACQ_SERVICE)
            return outcomes

        # found: tracked to its last data symbol unless something ends it
        m = BITS_PER_SYMBOL[entry.fields["modulation"]]
        data = entry.fields["data_symbols"]
        soft = np.asarray(burst.soft, dtype=np.int64)
        beats = burst_beats(soft, entry.carrier, entry.tag)
        p = entry.preamble_symbols
        last_sample = entry.centre_abs + 2 * h + 2 * (p + data - 1) + INTERP_MARGIN
        first_sample = entry.centre_abs - 2 * h + 2 * (p + data - 1) - 2
        close_first = self.cycle_of(entry.carrier, max(first_sample, 0)) or take_first
        last_cycle = self.cycle_of(entry.carrier, last_sample)
        close_last = (last_cycle + self.close_slack) if last_cycle is not None else None
        if close_last is not None:
            close_last += sum(last - first + 1 for first, last in self.stalls
                              if last >= take_first and first <= close_last)
        times["done"] = (close_first, close_last if close_last is not None else float("inf"))
        times["last_input"] = self.cycle_of(entry.carrier, entry.centre_abs - MF_DELAY
                                            + 2 * (p + data) - 1)

        full = Outcome(regs.DETECTED, self._status(entry, regs.DETECTED, symbols=data,
                                                    estimates=estimates),
                       output="full", beats=beats, modulation=entry.fields["modulation"])
        if burst.result != regs.DETECTED:
            # the DSP model ended the burst itself (an early end it can decide alone)
            full = Outcome(burst.result, self._status(entry, burst.result, estimates=estimates),
                           output="early", beats=beats, modulation=entry.fields["modulation"])

        ends = []
        rate_event, disable_event = self._interrupts(rate, disable, take_last + ACQ_SERVICE,
                                                     close_first, close_last)
        position = int(burst.acq.position) if burst.acq is not None else entry.centre_abs
        for event, code in ((rate_event, regs.RATE_ERROR_RESULT), (disable_event, regs.ABORTED)):
            if event is None:
                continue
            checked = None
            if code == regs.RATE_ERROR_RESULT:
                bad = self.counter_at(entry.carrier, event[0] + 1) - 1
                symbols_clean = max(0, (bad - INTERP_MARGIN - position) // 2 - p)
                checked = min(symbols_clean, data) * m
            ends.append((event, Outcome(code, self._status(entry, code, estimates=estimates),
                                        output="early", beats=beats,
                                        modulation=entry.fields["modulation"],
                                        checked_values=checked)))
        overrun = self._overrun(entry, take_first, close_last, m, data)
        if overrun is not None:
            ends.append(((None, overrun == "certain"), Outcome(
                regs.OVERRUN, self._status(entry, regs.OVERRUN, estimates=estimates),
                output="early", beats=beats, modulation=entry.fields["modulation"])))
        stop_certain = any(event[1] for event, _ in ends)
        if rate_event is not None and rate_event[1]:
            ends = [(event, outcome) for event, outcome in ends
                    if outcome.result != regs.ABORTED or event[0] + EVENT_LATENCY < rate_event[0]]
        outcomes += [outcome for _, outcome in ends]
        if not stop_certain:
            outcomes.append(full)
        return outcomes

    def _overrun(self, entry, take_first, close_last, m, data):
        """None, "possible" or "certain" for an output stall during the burst's tracking."""
        result = None
        ring = self.cfg.ring_samples
        for first, last in self.stalls:
            if close_last is not None and first > close_last:
                continue
            if last < take_first:
                continue
            begin = max(first, take_first)
            arrived = self.counter_at(entry.carrier, last) - self.counter_at(entry.carrier, begin)
            burst_end = entry.centre_abs + 2 * (entry.preamble_symbols + data)
            ahead = 2 * (8 * self.cfg.out_depth // m + 16)
            if arrived > ring + ahead + 64 and \
                    self.counter_at(entry.carrier, begin) + ring + ahead + 64 < burst_end:
                return "certain"
            if arrived > 32:
                result = "possible"
        return result

def _unique(outcomes):
    seen = []
    for outcome in outcomes:
        if not any(o.result == outcome.result and o.words == outcome.words
                   and o.output == outcome.output for o in seen):
            seen.append(outcome)
    return seen
