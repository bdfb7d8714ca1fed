# Expected record fields from the model

import math
import os

import numpy as np

import channel as chm
import receiver as rx
import rxcase
import waveform as wf

REG_CH_BASE = 0x1000
CH_ALARM_OFFSET = 8
CH_ALARM_RESET = 0x00100004
REG_ALARM_LO = 0x00A8
REG_ALARM_HI = 0x00AC

# record units: SNR in dB with 8 fraction bits, frequency in cycles per symbol with 16
SNR_ONE = 256
FREQ_ONE = 65536

# SNR field of a noiseless burst, and its largest difference from the floating-point estimate on
# the same symbols, from the specification's Receiver parameters, SNR estimate
SNR_SATURATION = 0x1400
SNR_TOLERANCE_DB = 0.125

# Coarse frequency bounds and the station time latch window from the specification's Records:
# frequency within 197 for a noiseless burst and 262 at Es/N0 10 dB; latch from 8 symbols to 12
# symbols plus 320 clocks after the UW's last symbol enters, in round-robin order.
FREQ_TOLERANCE_NOISELESS = 197
FREQ_TOLERANCE_10DB = 262
FREQ_ESN0_DB = 10.0
CLOCK_HZ = 360e6
LATCH_LOW_SYMBOLS = 8.0
LATCH_LOW_CLOCKS = 0
LATCH_HIGH_SYMBOLS = 12.0
LATCH_HIGH_CLOCKS = 320
LANE_PERIOD = 32

# A lock bit is predicted only where the receiver's ratio is this factor clear of the threshold.
LOCK_MARGIN = 2.0

# Near a threshold t of 1 the lock test is decided by the shortfall 1 - a/b against 1 - t, so it
# is predicted only where the two are this factor apart. The block derotates through a 1,024-point
# phase table with integer rounding, which the receiver does not follow. A whole table step of
# phase error takes 2*(2*pi/1024)^2 off a/b, and that is added to the receiver's shortfall before
# a test is predicted to pass.
LOCK_SHORTFALL_MARGIN = 4.0
LOCK_ROUNDING = 2.0 * (2.0 * math.pi / 1024) ** 2

# A model declaration belongs to a sent burst when its UW time is this close, in symbols.
MATCH_SYMBOLS = 3.0

# Input samples of exactly zero ahead of a noisy burst that leave its SNR unpredicted.
SILENCE_SAMPLES = 256


def unknown(reason):
    return "?" + reason


def channel_writes(ops):
    """Register writes of a list of APB operations, as (address, value)."""
    writes = []
    for op in ops:
        parts = op.split()
        if len(parts) == 3 and parts[0] == "W":
            writes.append((int(parts[1], 16), int(parts[2], 16)))
    return writes


def alarm_settings(setup_ops, channel):
    word = CH_ALARM_RESET
    for addr, value in channel_writes(setup_ops):
        if addr == REG_CH_BASE + 16 * channel + CH_ALARM_OFFSET:
            word = value
    threshold = word & 0xFF
    window = max(1, (word >> 16) & 0xFF)
    return threshold, window


def alarm_touched(action_ops, channel):
    """True when a timed action writes the channel's alarm settings or clears its alarm bit."""
    for addr, value in channel_writes(action_ops):
        if addr == REG_CH_BASE + 16 * channel + CH_ALARM_OFFSET:
            return True
        if addr == (REG_ALARM_LO if channel < 32 else REG_ALARM_HI) and (value >> (channel % 32)) & 1:
            return True
    return False


def alarm_bits(case, channel, setup_ops):
    """Alarm bit after each message of the channel, keyed by (enable, burst_seq, index)."""
    own = [b for b in case.bursts if b["channel"] == channel]
    decoded = [b for b in own if b["rate"] not in (wf.RATE_RSVD, wf.RATE_NONE)]
    failures = sum(b["bad"] for b in decoded)
    threshold, window = alarm_settings(setup_ops, channel)
    exact = bool(case.spec.get("exact", 1 if case.noiseless else 0))
    exact = exact or case.channel_noiseless(channel)
    out = {}

    # A window count can never exceed a threshold of at least the window.
    if threshold >= window or (failures == 0 and exact):
        for b in decoded:
            for m in range(b["count"]):
                out[(b["enable"], b["seq"], m)] = 0
        return out
    if not exact:
        reason = unknown("noise_may_fail_crc")
    elif alarm_touched([op for _, op in case.actions], channel):
        reason = unknown("alarm_written_in_run")
    else:
        reason = None

    # Count failures in consecutive windows of messages from the enable.
    alarm = 0
    count = 0
    seen = 0
    enable = 0
    for b in decoded:
        if b["enable"] != enable:
            reason = reason or unknown("alarm_across_enables")
        for m, bits in enumerate(b["messages"]):
            if reason is not None:
                out[(b["enable"], b["seq"], m)] = reason
                continue
            passed, _ = wf.check_message(bits, b["crc"])
            if seen % window == 0:
                count = 0
            seen += 1
            count += 0 if passed else 1
            if count > threshold:
                alarm = 1
            out[(b["enable"], b["seq"], m)] = alarm
        if b["presence"] == 2:
            reason = reason or unknown("burst_may_be_cut")
    return out


def receiver_params(setup_ops):
    regs = {}
    for addr, value in channel_writes(setup_ops):
        if addr in rxcase.REG_NAMES:
            regs[rxcase.REG_NAMES[addr]] = value
    return rxcase.params_from_regs(regs)


def model_bursts(case, channel, symbol_rate, params):
    """Floating-point receiver's declarations on the channel's own quantized samples."""
    i, q = case.streams[channel]
    samples = np.asarray(i, dtype=float) + 1j * np.asarray(q, dtype=float)
    receiver = rx.ChannelReceiver(symbol_rate, params)
    return receiver.run(samples)


def snr_field(burst, noiseless, per_record):
    """Expected SNR field and its range in record units. The specification lets the field take
    from 0 to 32 header symbols, those after the block's own timing seed, so the range covers
    the estimates of every such set, each widened by the stated tolerance. In noise the range is
    given only where the case asks for it, because the stated tolerance holds against the
    block's own matched-filter outputs, and the model's differ from them."""
    if noiseless:
        return SNR_SATURATION, SNR_SATURATION, SNR_SATURATION
    if not per_record:
        return unknown("front_end_differs"), 0, 0
    if burst.snr_db is None:
        reason = unknown("model_gave_no_estimate")
        return reason, 0, 0
    low = min(burst.snr_sets) - SNR_TOLERANCE_DB
    high = max(burst.snr_sets) + SNR_TOLERANCE_DB
    return (int(round(burst.snr_db * SNR_ONE)), int(math.floor(low * SNR_ONE)),
            int(math.ceil(high * SNR_ONE)))


def lock_test(ratio, threshold):
    """Predicted outcome of a >= t*b for a receiver lock ratio a/b, or a reason."""
    if ratio >= LOCK_MARGIN * threshold:
        return 1
    if ratio < threshold / LOCK_MARGIN:
        return 0
    allowed = 1.0 - threshold
    if 1.0 - ratio + LOCK_ROUNDING <= allowed / LOCK_SHORTFALL_MARGIN:
        return 1
    if 1.0 - ratio >= allowed * LOCK_SHORTFALL_MARGIN:
        return 0
    return unknown("near_lock_threshold")


def lock_field(burst, threshold):
    if burst.lock_ratio is None:
        return unknown("model_has_no_payload")
    return lock_test(burst.lock_ratio, threshold)


def lock_loss_field(burst, threshold):
    """1 when the burst is out of lock after one of its payload symbols, from the receiver's
    least lock ratio over the payload."""
    if burst.lock_ratio is None:
        return unknown("model_has_no_payload")
    held = lock_test(burst.lock_min, threshold)
    if isinstance(held, str):
        return held
    return 1 - held


def zero_run(stream, first):
    """Samples of exactly zero just before sample first."""
    i_part, q_part = stream
    nonzero = np.nonzero((i_part[:first] != 0) | (q_part[:first] != 0))[0]
    return first - (int(nonzero[-1]) + 1 if len(nonzero) else 0)


def frequency_field(case, c, placement):
    """Expected coarse frequency and tolerance in record units."""
    freq = placement.freq / (1.0 + 1e-6 * placement.ppm)
    value = int(round(freq * FREQ_ONE))
    if case.channel_noiseless(c):
        return value, FREQ_TOLERANCE_NOISELESS
    if case.esn0([chan for chan in case.spec["channels"] if int(chan["channel"]) == c][0]) \
            < FREQ_ESN0_DB:
        return unknown("below_10db"), 0
    return value, FREQ_TOLERANCE_10DB


def latch_window(case, placement):
    """Station time latch window in clocks after the UW's last sample is accepted. In another
    order a held sample of the channel can add a clock for each clock it waits, at most one
    lane period for each sample of the window."""
    if int(case.spec.get("tb", {}).get("gaps", 0)) > 0:
        return None
    symbol = CLOCK_HZ / (placement.symbol_rate * (1.0 + 1e-6 * placement.ppm))
    low = int(math.floor(LATCH_LOW_SYMBOLS * symbol + LATCH_LOW_CLOCKS))
    high = int(math.ceil(LATCH_HIGH_SYMBOLS * symbol + LATCH_HIGH_CLOCKS))
    if case.spec["order"] != "round_robin":
        high += LANE_PERIOD * int(math.ceil(high / LANE_PERIOD))
    return low, high


def burst_fields(case, index, rates, setup_ops):
    """Expected fields of every sent burst, keyed by (channel, enable, burst_seq)."""
    reconfigured = set()
    for b in case.bursts:
        if b["enable"] > 0:
            reconfigured.add(b["channel"])
    params = receiver_params(setup_ops)
    out = {}
    for c in sorted(set(b["channel"] for b in case.bursts)):
        own = [b for b in case.bursts if b["channel"] == c]
        if c in reconfigured:
            found = None
        else:
            found = model_bursts(case, c, rates[c], params)
        for b in own:
            p = b["placement"]
            sps = p.sps
            uw_end = p.centre(wf.UW_LEN - 1)
            fields = {}

            # detection time: the first sample after the UW's last symbol
            fields["uw_line"] = int(index[c][int(math.floor(uw_end)) + 1])

            # coarse frequency against the true offset, per symbol of the burst's clock
            fields["freq"], fields["freq_tol"] = frequency_field(case, c, p)
            first = int(math.floor(p.start - chm.PULSE_SPAN * sps))
            quiet = zero_run(case.streams[c], max(first, 0))

            # station time latch window
            window = latch_window(case, p)
            if window is None:
                fields["uw_line"] = unknown("lane_gaps")
                window = (0, 0)
            fields["time_low"], fields["time_high"] = window

            # SNR and lock from the floating-point receiver's declaration of this burst
            match = None
            if found is None:
                reason = unknown("channel_reconfigured")
            else:
                reason = unknown("model_missed_burst")
                for r in found:
                    if abs(r.uw_time - uw_end) <= MATCH_SYMBOLS * sps and r.header_ok:
                        match = r
                        break
            # The model's AGC settles about three times faster than the block's, so after
            # silence the two disagree on the amplitude drift within the estimate's symbols.
            if match is None:
                fields["snr"], fields["snr_low"], fields["snr_high"] = reason, 0, 0
                fields["lock"] = reason
                fields["lock_loss"] = reason
            else:
                fields["snr"], fields["snr_low"], fields["snr_high"] = snr_field(
                    match, case.channel_noiseless(c), bool(case.spec.get("snr_per_record")))
                if quiet >= SILENCE_SAMPLES and not case.channel_noiseless(c):
                    fields["snr"] = unknown("agc_after_silence")
                fields["lock"] = lock_field(match, params.lock_thr / 65536.0)
                fields["lock_loss"] = lock_loss_field(match, params.lock_thr / 65536.0)
            out[(c, b["enable"], b["seq"])] = fields
    return out


def write_fields(case, outdir, index, rates, setup_ops):
    """Write fields.txt: the expected SNR, frequency, lock, alarm, bit errors and detection line
    of every record of expected.txt, in its order."""
    bursts = burst_fields(case, index, rates, setup_ops)
    case.lock_losses = dict((key, f["lock_loss"]) for key, f in bursts.items())
    alarms = {}
    for c in sorted(set(r["channel"] for r in case.records)):
        alarms[c] = alarm_bits(case, c, setup_ops)
    lines = ["# generated by dv/model/rbgen.py from %s, do not edit" % case.name,
             "# channel enable burst_seq index snr snr_low snr_high freq freq_tol lock alarm bit_errors "
             "uw_line time_low time_high",
             "# a value ?reason is not predicted by the model"]
    for r in case.records:
        c = r["channel"]
        f = bursts[(c, r["enable"], r["seq"])]
        alarm = alarms[c].get((r["enable"], r["seq"], r["index"]), unknown("message_not_modelled"))
        bit_errors = 0 if case.channel_noiseless(c) else unknown("noise")
        lines.append(" ".join(str(v) for v in (
            c, r["enable"], r["seq"], r["index"], f["snr"], f["snr_low"], f["snr_high"], f["freq"],
            f["freq_tol"],
            f["lock"], alarm, bit_errors, f["uw_line"], f["time_low"], f["time_high"])))
    with open(os.path.join(outdir, "fields.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    print("  fields.txt: %d records" % len(case.records))
