"""Fixed-point model of one channel: conditioner, trigger, pile-up detector and integrator."""

import bisect

from . import spec

# Nominal clocks from the last gate sample until the processor takes the event, and the spread
RELEASE_NOMINAL = spec.L_LOOK + 4
RELEASE_SPREAD = 40

# Clocks before the earliest copy in which arm activity makes the copy clock depend on the pipeline
APPLY_QUIET = 24

# Constants held as module names for the sample loop
SAMPLE_MAX = spec.SAMPLE_MAX
PREFIX_MASK = spec.PREFIX_MOD - 1
BAD_MASK = spec.BAD_MOD - 1
WARMUP_CLOCKS = spec.WARMUP_CLOCKS
STUCK_MASK = spec.STUCK_WINDOW - 1
OPEN_DEPTH = spec.OPEN_DEPTH
BASE_FRAC = spec.BASE_FRAC
NOISE_SHIFT = spec.NOISE_SHIFT
SETTLE_MAX = spec.SETTLE_MAX
IN_WINDOW_RUN = spec.IN_WINDOW_RUN
EXCURSION_MAX = spec.EXCURSION_MAX
NOISE_MAX = spec.NOISE_MAX
HYSTERESIS_LAG = spec.HYSTERESIS_LAG
PU_QUIET_RUN = spec.PU_QUIET_RUN
APPLY_WAIT = spec.APPLY_WAIT


def channel_settings(config):
    """Settings the sample loop reads in every clock, as a tuple."""
    return (config["polarity"], config["threshold"], config["rise"], config["bl_shift"],
            config["bl_window"] << spec.BASE_FRAC, config["exc_time"],
            spec.RESEED_FACTOR * config["exc_time"], config["pu_smooth"], config["pu_k"])


class ChannelInputs:
    """Everything a channel sees besides its lane, as per-clock arrays and event lists."""

    def __init__(self, length):
        self.length = length
        self.enable = [False] * length
        self.run = [False] * length
        self.apply_requests = []
        self.shadow = [(0, spec.default_config())]
        self.fraction_tables = [(0, list(range(64)))]
        self.stuck_clears = []

    def shadow_at(self, clock):
        """Shadow settings as they stand in the given clock."""
        config = self.shadow[0][1]
        for effective, value in self.shadow:
            if effective <= clock:
                config = value
        return dict(config)

    def fraction_table_at(self, clock):
        table = self.fraction_tables[0][1]
        for effective, value in self.fraction_tables:
            if effective <= clock:
                table = value
        return table


class ChannelModel:
    """Runs one channel over one reset segment, sample by sample."""

    def __init__(self, channel, data, valid, over_range, inputs, exact=True):
        self.channel = channel
        self.data = data
        self.valid = valid
        self.over_range = over_range
        self.inputs = inputs
        self.length = len(data)
        self.exact = exact

    # Run the whole segment
    def run(self):
        length = self.length
        data = self.data
        valid = self.valid
        over = self.over_range
        inputs = self.inputs

        config = spec.default_config()
        self.config_changes = [(0, dict(config))]
        x = [0] * length
        bad = [0] * length
        prefix = [0] * length
        bad_prefix = [0] * length
        self.x = x
        self.prefix = prefix
        self.bad_prefix = bad_prefix

        # Conditioner state
        base = 0
        base_float = 0.0
        noise_acc = 0
        settle = 0
        excursion = 0
        run_inside = 0
        settled = False
        noise_now = 0
        seed_pending = False
        noise_clear_pending = False
        exc_time_evaluated = 0
        self.baseline = [0] * length
        self.baseline_float = [0.0] * length
        self.noise = [0] * length
        self.settled = [False] * length
        self.excursion_flag = [False] * length
        self.warmup_flag = [False] * length
        self.busy = [False] * length
        self.pending_flag = [False] * length

        # Trigger state
        arm = None
        holdoff_end = -1
        busy_end = -1
        warmup_start = None
        epoch = -1
        epoch_start = [0]
        pending = False
        apply_requests = sorted(inputs.apply_requests)
        apply_index = 0
        self.apply_copies = []
        self.triggers = []
        self.rejects = []
        self.marks = []
        self.live = [0] * length
        self.dead = [0] * length
        self.over_range_count = []
        self.missing_count = []
        self.uncertain = []
        self.arm_active = [False] * length
        previous_enable = False
        polarity_changed_at = None

        # Pile-up state
        pu_state = 0
        pu_quiet = 0
        pu_start = None
        previous_p = 0

        # Stuck-bit state
        stuck_low = 0
        stuck_high = 0
        toggled = 0
        last_valid_code = None
        window_has_valid = False
        window_origin = 0
        self.stuck = [0] * length
        clears = sorted(inputs.stuck_clears)
        clear_index = 0

        held_release = []
        drain_end = -1
        copy_clock = None
        pending_since = None
        last_trigger_end = -spec.L_DEC - 1
        last_arm_sample = -APPLY_QUIET - 1

        accumulated = 0
        bad_accumulated = 0
        held_x = 0
        settings = channel_settings(config)
        baseline_out = self.baseline
        baseline_float_out = self.baseline_float
        noise_out = self.noise
        settled_out = self.settled
        excursion_out = self.excursion_flag
        arm_active = self.arm_active
        busy_out = self.busy
        for t in range(length):
            # Apply copy made in the previous clock
            if copy_clock == t - 1:
                new_config = inputs.shadow_at(copy_clock)
                if new_config["polarity"] != config["polarity"]:
                    polarity_changed_at = t
                config = new_config
                settings = channel_settings(config)
                self.config_changes.append((t, dict(config)))
            (polarity, threshold, rise, shift, window, exc_time, reseed_limit, smooth,
             pu_k) = settings
            while apply_index < len(apply_requests) and apply_requests[apply_index] <= t:
                if not pending:
                    pending = True
                    pending_since = t
                apply_index += 1
            while held_release and held_release[0] <= t - RELEASE_SPREAD:
                held_release.pop(0)

            enabled_bit = inputs.enable[t]
            run_bit = inputs.run[t]
            restart = enabled_bit and not previous_enable

            # Conditioned sample
            if valid[t]:
                code = data[t]
                held_x = SAMPLE_MAX - code if polarity else code
                is_over = over[t] or code == 0 or code == SAMPLE_MAX
                is_bad = 1 if is_over else 0
            else:
                if restart:
                    held_x = 0
                is_over = False
                is_bad = 1
            x[t] = held_x
            bad[t] = is_bad
            accumulated = (accumulated + held_x) & PREFIX_MASK
            bad_accumulated = (bad_accumulated + is_bad) & BAD_MASK
            prefix[t] = accumulated
            bad_prefix[t] = bad_accumulated
            if enabled_bit and run_bit:
                if not valid[t]:
                    self.missing_count.append(t)
                elif is_over:
                    self.over_range_count.append(t)

            # Warm-up, only while the channel is on
            if restart or (polarity_changed_at == t and enabled_bit):
                warmup_start = t
            previous_enable = enabled_bit
            in_warmup = (enabled_bit and warmup_start is not None
                         and warmup_start <= t < warmup_start + WARMUP_CLOCKS)
            if warmup_start == t:
                epoch += 1
                epoch_start.append(t)
                seed_pending = True
                pu_state = 0
                pu_quiet = 0
            if restart:
                noise_clear_pending = True
            if not enabled_bit:
                seed_pending = False
                noise_clear_pending = False
            self.warmup_flag[t] = in_warmup

            # Stuck-bit windows, counted from the enable clock
            if restart:
                stuck_low = 0
                stuck_high = 0
                window_origin = t
            while clear_index < len(clears) and clears[clear_index][0] <= t:
                stuck_low &= ~clears[clear_index][1]
                stuck_high &= ~clears[clear_index][2]
                clear_index += 1
            if enabled_bit:
                if not (t - window_origin) & STUCK_MASK:
                    toggled = 0
                    last_valid_code = None
                    window_has_valid = False
                if valid[t]:
                    if last_valid_code is not None:
                        toggled |= last_valid_code ^ data[t]
                    last_valid_code = data[t]
                    window_has_valid = True
            self.stuck[t] = stuck_low | stuck_high << 16
            fault_now = (stuck_low | stuck_high) != 0

            # Trigger. An enable clock ends the hold-off and busy samples of every earlier arm,
            # and an arm it interrupts is finished without either.
            if restart:
                holdoff_end = min(holdoff_end, t - 1)
                busy_end = min(busy_end, t - 1)
                if arm is not None:
                    arm["stale"] = True
            rise_value = held_x - (x[t - rise] if t >= rise else 0)
            armable = (run_bit and enabled_bit and not pending and not in_warmup
                       and arm is None and t > holdoff_end)
            queue_full = len(held_release) >= OPEN_DEPTH and sum(
                1 for release in held_release if release > t) >= OPEN_DEPTH
            if enabled_bit and run_bit:
                if armable and not queue_full:
                    self.live[t] = 1
                else:
                    self.dead[t] = 1
            if armable and rise_value >= threshold:
                level = x[t - rise] if t >= rise else 0
                arm = {"onset": t, "level": level, "config": config, "base": base,
                       "base_float": base_float, "settled": settled, "crossing": None, "epoch": epoch,
                       "stale": False}
            stale_arm = arm is not None and arm["stale"]
            if arm is not None:
                arm_active[t] = True
                outcome = step_arm(arm, t, x, rise_value)
                if outcome is not None:
                    arm_config = arm["config"]
                    if outcome == "reject":
                        self.rejects.append({"onset": arm["onset"], "end": t})
                    else:
                        crossing, a_value, b_value = outcome
                        raw = raw_fraction(a_value, b_value)
                        reference = crossing - 1
                        gate_start = reference - arm_config["pre"]
                        gate_span = max(arm_config["short"], arm_config["long"])
                        last_gate = gate_start + gate_span - 1
                        lookup_table = inputs.fraction_table_at(t)
                        late_table = inputs.fraction_table_at(t + spec.L_DEC)
                        release = last_gate + RELEASE_NOMINAL
                        opening = t + spec.L_DEC
                        held_count = sum(1 for value in held_release if value > opening)
                        held_most = sum(1 for value in held_release if value + RELEASE_SPREAD > t)
                        held_least = sum(1 for value in held_release if value - 4 > opening)
                        lost = held_count >= spec.OPEN_DEPTH
                        trigger = {
                            "onset": arm["onset"], "end": t, "crossing": crossing,
                            "reference": reference, "raw": raw,
                            "fraction": lookup_table[raw],
                            "fraction_late": late_table[raw],
                            "a": a_value, "b": b_value,
                            "gate_start": gate_start, "last_gate": last_gate,
                            "config": arm_config, "base": arm["base"],
                            "base_float": arm["base_float"],
                            "settled": arm["settled"], "fault": fault_now,
                            "epoch": arm["epoch"], "lost": lost,
                            "lost_uncertain": (held_most >= spec.OPEN_DEPTH) != (held_least >= spec.OPEN_DEPTH),
                            "release": release,
                            "level": arm["level"],
                        }
                        self.triggers.append(trigger)
                        if not lost:
                            held_release.append(release)
                        if not arm["stale"]:
                            holdoff_end = t + arm_config["holdoff"]
                            busy_end = max(busy_end, holdoff_end, last_gate)
                        drain_end = max(drain_end, last_gate + spec.L_LOOK)
                    if outcome != "reject":
                        last_trigger_end = t
                    arm = None

            busy_now = (arm_active[t] and not stale_arm) or t <= busy_end
            busy_out[t] = busy_now
            if arm_active[t]:
                last_arm_sample = t

            # Baseline, noise and excursion on evaluated samples, held while the channel is off
            if enabled_bit and not t & 1:
                exc_time_evaluated = exc_time
                big_x = held_x << BASE_FRAC
                difference = big_x - base
                inside = -window <= difference <= window
                reseed = exc_time != 0 and excursion >= reseed_limit and not busy_now
                if seed_pending or reseed:
                    if noise_clear_pending:
                        noise_acc = 0
                        noise_clear_pending = False
                    base = big_x
                    base_float = float(big_x)
                    settle = 0
                    excursion = 0
                    run_inside = 0
                    seed_pending = False
                elif not busy_now:
                    if inside:
                        base += (2 * difference + (1 << shift)) >> (shift + 1)
                        base_float += (big_x - base_float) / (1 << shift)
                        noise_acc += ((difference if difference >= 0 else -difference) >> NOISE_SHIFT) - (
                            noise_acc >> NOISE_SHIFT)
                        if settle < SETTLE_MAX:
                            settle += 1
                        if run_inside < IN_WINDOW_RUN:
                            run_inside += 1
                        if run_inside == IN_WINDOW_RUN:
                            excursion = 0
                    else:
                        run_inside = 0
                        if excursion < EXCURSION_MAX:
                            excursion += 1
                settled = settle >= (1 << (shift + 2))
                noise_now = noise_acc + (noise_acc >> 2)
                if noise_now > NOISE_MAX:
                    noise_now = NOISE_MAX
            baseline_out[t] = base
            baseline_float_out[t] = base_float
            noise_out[t] = noise_now
            settled_out[t] = settled
            excursion_out[t] = exc_time_evaluated != 0 and excursion >= exc_time_evaluated

            # Pile-up detector
            p_value = (held_x - (x[t - 1] if t >= 1 else 0)) - (
                (x[t - smooth] if t >= smooth else 0) - (x[t - smooth - 1] if t >= smooth + 1 else 0))
            lagged = noise_out[t - HYSTERESIS_LAG] if t >= HYSTERESIS_LAG else 0
            hysteresis = (pu_k * lagged) >> 14
            if hysteresis < 1:
                hysteresis = 1
            if p_value > 0 and previous_p <= 0:
                pu_start = t
            previous_p = p_value
            if in_warmup:
                pu_state = 0
                pu_quiet = 0
            else:
                if -hysteresis <= p_value <= hysteresis:
                    pu_quiet += 1
                else:
                    pu_quiet = 0
                if pu_state != 0 and pu_quiet >= PU_QUIET_RUN:
                    pu_state = 0
                    pu_quiet = 0
                elif pu_state == 0:
                    if p_value > hysteresis:
                        pu_state = 1
                elif pu_state == 1:
                    if p_value < -hysteresis:
                        pu_state = 2
                elif pu_state == 2:
                    if p_value > hysteresis:
                        pu_state = 3
                elif pu_state == 3:
                    if p_value < -hysteresis:
                        pu_state = 2
                        onset = max(pu_start, t - spec.MARK_SPAN_MAX)
                        # An off channel marks only until it has drained, and later marks
                        # could not flag any event
                        if enabled_bit or arm is not None or t <= drain_end:
                            self.marks.append({"onset": onset, "epoch": epoch, "at": t})

            # Copy the shadow in the first idle clock at least APPLY_WAIT after the write completed,
            # which is the clock before the request became pending
            if (pending and t >= pending_since - 1 + APPLY_WAIT and arm is None
                    and last_trigger_end + spec.L_DEC < t and all(release <= t for release in held_release)):
                copy_clock = t
                pending = False
                self.apply_copies.append(t)
                earliest = pending_since - 1 + spec.APPLY_WAIT
                if t > earliest or last_arm_sample >= earliest - APPLY_QUIET:
                    self.uncertain.append((t - RELEASE_SPREAD, t + RELEASE_SPREAD, "apply copy"))
            self.pending_flag[t] = pending or copy_clock == t

            # Window end for stuck bits
            if enabled_bit and (t - window_origin) & STUCK_MASK == STUCK_MASK and window_has_valid:
                for bit in range(13):
                    above = toggled >> (bit + 1)
                    if not (toggled >> bit) & 1 and above:
                        if (last_valid_code >> bit) & 1:
                            stuck_high |= 1 << bit
                        else:
                            stuck_low |= 1 << bit

        self.epoch_start = epoch_start
        self.final_pending = pending
        return self


def baseline_step(difference, shift):
    """floor(D / 2^k + 1/2): the step rounded half up, which for a zero shift is D itself."""
    return (2 * difference + (1 << shift)) >> (shift + 1)


def cfd_value(x, t, level, config):
    delay = config["cfd_delay"]
    fraction = config["cfd_fraction"]
    delayed = x[t - delay] if t >= delay else 0
    return 256 * delayed - fraction * x[t] - (256 - fraction) * level


def step_arm(arm, t, x, rise_value):
    """Advance an arm by sample t. Returns None, 'reject' or (m, a, b)."""
    config = arm["config"]
    onset = arm["onset"]
    offset = t - onset
    if offset < config["min_width"] and rise_value < config["threshold"]:
        return "reject"
    if arm["crossing"] is None and 1 <= offset <= spec.CROSSING_SEARCH:
        before = cfd_value(x, t - 1, arm["level"], config)
        after = cfd_value(x, t, arm["level"], config)
        if before < 0 <= after:
            arm["crossing"] = (t, -before, after)
    if arm["crossing"] is not None and offset >= config["min_width"] - 1:
        return arm["crossing"]
    if offset >= spec.CROSSING_SEARCH:
        return "reject"
    return None


def raw_fraction(a_value, b_value):
    """Raw fraction min(63, floor(64 a / (a + b)))."""
    return min(63, (64 * a_value) // (a_value + b_value))


def gate_integral(prefix, start, length, base):
    """Q2 integral of a gate and whether it saturated."""
    if length <= 0:
        return 0, False
    end = start + length - 1
    before = prefix[start - 1] if start >= 1 else 0
    raw = (prefix[end] - before) % spec.PREFIX_MOD
    value = 4 * raw - (length * base + 128) // 256
    if value < spec.SUM_MIN:
        return spec.SUM_MIN, True
    if value > spec.SUM_MAX:
        return spec.SUM_MAX, True
    return value, False


def gate_integral_float(prefix, start, length, base_float):
    if length <= 0:
        return 0.0
    end = start + length - 1
    before = prefix[start - 1] if start >= 1 else 0
    raw = (prefix[end] - before) % spec.PREFIX_MOD
    return 4.0 * raw - length * base_float / 256.0


def build_events(model):
    """Closed events of a channel in trigger order, with integrals and flags."""
    triggers = model.triggers
    onsets_by_epoch = {}
    for trigger in triggers:
        onsets_by_epoch.setdefault(trigger["epoch"], []).append(trigger["onset"])
    marks_by_epoch = {}
    for mark in model.marks:
        marks_by_epoch.setdefault(mark["epoch"], []).append(mark["onset"])
    for values in marks_by_epoch.values():
        values.sort()

    events = []
    previous_onset = {}
    for index, trigger in enumerate(triggers):
        config = trigger["config"]
        epoch = trigger["epoch"]
        start = trigger["gate_start"]
        long_len = config["long"]
        short_len = config["short"]
        tail_start = config["tail"]
        span = max(short_len, long_len)
        base = trigger["base"]
        flags = 0
        if start + span - 1 >= len(model.prefix):
            # Gates run past the end of the segment, so a reset abandons the event
            continue

        short, sat_short = gate_integral(model.prefix, start, short_len, base)
        total, sat_total = gate_integral(model.prefix, start, long_len, base)
        tail_len = long_len - tail_start if tail_start < long_len else 0
        tail, sat_tail = gate_integral(model.prefix, start + tail_start, tail_len, base)
        if sat_short:
            flags |= spec.FLAG_SAT_SHORT
        if sat_tail:
            flags |= spec.FLAG_SAT_TAIL
        if sat_total:
            flags |= spec.FLAG_SAT_TOTAL

        marks = marks_by_epoch.get(epoch, [])
        low = bisect.bisect_left(marks, start)
        if low < len(marks) and marks[low] <= start + long_len - 1:
            flags |= spec.FLAG_PILEUP
        for other in onsets_by_epoch.get(epoch, []):
            if other != trigger["onset"] and start <= other <= start + long_len - 1:
                flags |= spec.FLAG_SECOND_TRIGGER
                break
        if config["tail_window"] and epoch in previous_onset:
            if trigger["onset"] - previous_onset[epoch] <= config["tail_window"]:
                flags |= spec.FLAG_RIDING
        previous_onset[epoch] = trigger["onset"]

        last = start + span - 1
        before = model.bad_prefix[start - 1] if start >= 1 else 0
        if (model.bad_prefix[last] - before) % spec.BAD_MOD:
            flags |= spec.FLAG_BAD_SAMPLE
        if not trigger["settled"]:
            flags |= spec.FLAG_BASELINE_UNSETTLED
        if trigger["fault"]:
            flags |= spec.FLAG_CHANNEL_FAULT

        base_float = trigger["base_float"]
        event = {
            "index": index, "channel": model.channel, "trigger": trigger,
            "flags": flags, "short": short, "tail": tail, "total": total,
            "short_float": gate_integral_float(model.prefix, start, short_len, base_float),
            "tail_float": gate_integral_float(model.prefix, start + tail_start, tail_len, base_float),
            "total_float": gate_integral_float(model.prefix, start, long_len, base_float),
            "lost": trigger["lost"],
        }
        events.append(event)

    mark_after_loss(events)
    return events


def mark_after_loss(events):
    """Set AFTER_LOSS on the first kept event after each run of lost triggers."""
    after_loss = False
    for event in events:
        if event["lost"]:
            after_loss = True
        elif after_loss:
            event["flags"] |= spec.FLAG_AFTER_LOSS
            after_loss = False
