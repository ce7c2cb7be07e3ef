#!/usr/bin/env python3
# ============================================================================
# gen_case.py : top-level test case generator
# ============================================================================

import argparse
import itertools
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ms_case_image as image  # noqa: E402
import ms_case_radio as radio  # noqa: E402

MAX_LEAVES = 64
MAX_PORTS = 16
MAX_RB = 273
# Context tile by N (interface specification, section 6.1): tile stride,
# R record bytes, offset of the y' records and y' record bytes
CONTEXT_LAYOUT = {False: (6144, 64, 768, 32), True: (13824, 256, 3072, 64)}
RESP_CODES = {"slverr": 2, "decerr": 3}

# Keys of a job and their defaults. A list value in a group expands into one
# job per element, crossed with the other lists of the group.
JOB_DEFAULTS = {
    "ring": 0,
    "n": 1,
    "m": 1,
    "mod": 0,
    "span": "random",
    "rb_count": 1,
    "rb_start": "random",
    "clip": "random",
    "channel": "iid",
    "rho_rx": 0.5,
    "rho_tx": 0.3,
    "snr_db": 15.0,
    "noise_spread_db": 0.0,
    "gain": "random",
    "irq": "random",
    "fence": 0,
    "place": "packed",
    "zero_layer": -1,
    "y_gain": 1.0,
    "y_outlier": 0.0,
    "invalid": "",
    "role": "clean",
    "read_error": None,
    "write_error": None,
    "repeat": 1,
    "spill": 0,
    "reload": 0,
    "apriori": 0,
    "stream": 0,
    "context": "",
    "same_search": 0,
    "streams": "",
    "permute": 0,
    "span_high": "zero",
    "invalid_value": None,
    "format": "",
    "poke": [],
}

# Stream flags by name, so that one list key can sweep them
STREAM_SETS = {"": (0, 0), "apriori": (1, 0), "stream": (0, 1), "both": (1, 1)}

RING_DEFAULTS = {"size": 6, "weight": 1}

# Field breakers for INVALID jobs (interface specification, section 5.2)
INVALID_RULES = (
    "n_zero", "n_big", "m_below_n", "m_big", "rb_zero", "rb_past_end", "clip_zero",
    "clip_big", "span_zero", "span_over_pam", "span_product", "y_misaligned",
    "llr_pitch_misaligned", "spill", "reload", "apriori", "stream", "spill_reload",
    "permute_spill", "permute_reload", "permute_root_real", "permute_root_imag",
    "permute_leaves", "n_value", "m_value",
)


# ----------------------------------------------------------------------------
# Job expansion
# ----------------------------------------------------------------------------
def expand_groups(groups):
    jobs = []
    for group in groups:
        unknown = set(group) - set(JOB_DEFAULTS)
        if unknown:
            raise ValueError("unknown job keys %s" % ", ".join(sorted(unknown)))
        settings = dict(JOB_DEFAULTS)
        settings.update(group)
        keys = [k for k, v in settings.items() if isinstance(v, list)
                and k not in ("span", "read_error", "write_error", "poke")]
        if isinstance(settings["span"], list) and settings["span"] \
                and isinstance(settings["span"][0], (list, str)):
            keys.append("span")
        for values in itertools.product(*(settings[k] for k in keys)):
            job = dict(settings)
            job.update(zip(keys, values))
            if isinstance(job["m"], int) and job["m"] < job["n"] and not job["invalid"]:
                continue
            for _ in range(job["repeat"]):
                jobs.append(dict(job))
    return jobs


def spanning_vector(rng, kind, layers, mod, permute=False):
    levels = 2 * layers
    pam = radio.PAM_SIZE[mod]
    if isinstance(kind, list):
        return [int(v) for v in kind] + [0] * (image.SPAN_LEVELS - len(kind))
    span = [1] * levels
    # In the layer-permutation mode the two root levels take the cross of
    # P + 1 candidates, so their bytes stay 1 and only the lower levels span
    searched = levels - 2 if permute else levels
    limit = MAX_LEAVES // (pam + 1) if permute else MAX_LEAVES
    if kind == "ones":
        pass
    elif kind == "full":
        product = 1
        for level in range(searched - 1, -1, -1):
            span[level] = min(pam, limit // product)
            product *= span[level]
    elif kind == "random":
        product = 1
        for level in rng.permutation(searched):
            span[level] = int(rng.integers(1, min(pam, limit // product) + 1))
            product *= span[level]
    else:
        raise ValueError("unknown spanning vector %r" % kind)
    # Bytes above level 2N are ignored by the block, so fill them with noise.
    # Words 14 and 15 take noise only with span_high set to noise.
    return span + [int(rng.integers(0, 256)) for _ in range(8 - levels)]


def pick(rng, value, low, high):
    if value == "random":
        return int(rng.integers(low, high + 1))
    return value


def context_layout(layers):
    return CONTEXT_LAYOUT[layers > 4]


# ----------------------------------------------------------------------------
# Placement of one job
# ----------------------------------------------------------------------------
def place_job(rng, alloc, job):
    n, m, rbs = job["n"], job["m"], job["rb_count"]
    q = radio.BITS_PER_SYMBOL[job["mod"]]
    y_run = 4 * image.SUBCARRIERS * m * rbs
    llr_run = image.SUBCARRIERS * n * q * rbs
    h_bytes = 4 * image.SUBCARRIERS * m * n * rbs

    if job["place"] == "packed":
        y_pitch = y_run + 4 * int(rng.integers(0, 17))
        llr_pitch = llr_run + 4 * int(rng.integers(0, 17))
        y_offset = 4 * int(rng.integers(0, 8))
        llr_offset = int(rng.integers(0, 8)) * 4
    elif job["place"] == "aligned":
        # Beat-aligned runs that share no beat with another symbol's run
        y_pitch = 32 * (-(-y_run // 32) + int(rng.integers(0, 5)))
        llr_pitch = llr_run + 4 * int(rng.integers(0, 17))
        y_offset = 32 * int(rng.integers(0, 8))
        llr_offset = int(rng.integers(0, 8)) * 4
    elif job["place"] == "page_cross":
        # A pitch one page plus a little walks every run across a boundary
        y_pitch = image.PAGE_BYTES + 4 * int(rng.integers(1, 9))
        llr_pitch = image.PAGE_BYTES + 4 * int(rng.integers(1, 9))
        y_offset = image.PAGE_BYTES - y_run // 2 - 4 * int(rng.integers(0, 4))
        llr_offset = image.PAGE_BYTES - llr_run // 2 - 4 * int(rng.integers(0, 4))
    elif job["place"] == "page_pitch":
        # Page-multiple pitch: every run of the job crosses at the same place
        y_pitch = image.PAGE_BYTES * (1 + y_run // image.PAGE_BYTES)
        llr_pitch = image.PAGE_BYTES * (1 + llr_run // image.PAGE_BYTES)
        y_offset = image.PAGE_BYTES - 4 * (y_run // 12) - 36
        llr_offset = image.PAGE_BYTES - 4 * (llr_run // 12) - 20
    elif job["place"] == "cross_4g":
        # Every area straddles a 2^32 boundary, so the upper address byte
        # steps inside a run
        y_pitch = y_run + 4 * int(rng.integers(0, 17))
        llr_pitch = llr_run + 4 * int(rng.integers(0, 17))
        job["y_pitch"] = y_pitch
        job["llr_pitch"] = llr_pitch
        job["y_base"] = alloc.straddle(y_pitch * image.SYMBOLS, 4 * ((y_pitch * 7 + y_run // 2) // 4))
        job["llr_base"] = alloc.straddle(llr_pitch * image.SYMBOLS,
                                         4 * ((llr_pitch * 7 + llr_run // 2) // 4))
        job["h_base"] = alloc.straddle(h_bytes, 4 * (h_bytes // 8))
        job["noise_base"] = alloc.straddle(4 * rbs, 4 * (rbs // 2))
        job["ctx_base"] = 0
        return
    else:
        raise ValueError("unknown placement %r" % job["place"])

    y_offset %= image.PAGE_BYTES
    llr_offset %= image.PAGE_BYTES
    job["y_pitch"] = y_pitch
    job["llr_pitch"] = llr_pitch
    job["y_base"] = alloc.take(image.PAGE_BYTES + y_pitch * image.SYMBOLS, y_offset)
    job["llr_base"] = alloc.take(image.PAGE_BYTES + llr_pitch * image.SYMBOLS, llr_offset)
    job["h_base"] = alloc.take(h_bytes, 4 * int(rng.integers(0, 8)))
    job["noise_base"] = alloc.take(4 * rbs, 4 * int(rng.integers(0, 8)))
    job["ctx_base"] = 0


# ----------------------------------------------------------------------------
# Radio content of one job
# ----------------------------------------------------------------------------
def fill_job(rng, img, job):
    n, m, mod, rbs = job["n"], job["m"], job["mod"], job["rb_count"]
    if n < 1 or m < 1:
        return None
    q = radio.BITS_PER_SYMBOL[mod]
    count = image.SUBCARRIERS * rbs
    gain = float(job["gain"])

    # Channel per subcarrier, unit-energy symbols
    h = radio.channel(rng, count, m, n, job["channel"], job["rho_rx"], job["rho_tx"])
    if 0 <= job["zero_layer"] < n:
        h[:, :, job["zero_layer"]] = 0.0
    h_re, h_im = radio.quantize(h, gain)
    h_q = (h_re + 1j * h_im) / gain

    bits = rng.integers(0, 2, size=(image.SYMBOLS, count, n, q))
    x_re, x_im = radio.nr_modulate(bits, mod)
    symbols = (x_re + 1j * x_im) / np.sqrt(radio.ENERGY[mod])

    # Noise per RB, with the complex variance sigma^2 per receive sample
    sigma = 10.0 ** (-job["snr_db"] / 20.0)
    spread = rng.uniform(-job["noise_spread_db"], job["noise_spread_db"], size=rbs)
    sigma_rb = sigma * 10.0 ** (spread / 20.0)
    noise_words = [radio.noise_word(s * gain) for s in sigma_rb]
    sigma_sc = np.repeat(sigma_rb, image.SUBCARRIERS)
    noise = (rng.standard_normal((image.SYMBOLS, count, m))
             + 1j * rng.standard_normal((image.SYMBOLS, count, m))) / np.sqrt(2.0)
    noise *= sigma_sc[None, :, None]

    y = np.einsum("fmn,tfn->tfm", h_q, symbols) + noise
    y *= job["y_gain"]
    if job["y_outlier"] > 0.0:
        hit = rng.random(y.shape) < job["y_outlier"]
        corner = (np.where(rng.random(y.shape) < 0.5, 1.0, -1.0)
                  + 1j * np.where(rng.random(y.shape) < 0.5, 1.0, -1.0))
        y = np.where(hit, corner * 40.0, y)
    y_re, y_im = radio.quantize(y, gain)

    # H: subcarrier f, port m, layer n at word (f M + m) N + n
    img.write_words(job["h_base"], radio.sample_words(h_re, h_im).reshape(-1))
    img.write_words(job["noise_base"], noise_words)
    y_words = radio.sample_words(y_re, y_im).reshape(image.SYMBOLS, -1)
    for t in range(image.SYMBOLS):
        img.write_words(job["y_base"] + t * job["y_pitch"], y_words[t])
    return bits


# ----------------------------------------------------------------------------
# Invalid descriptors
# ----------------------------------------------------------------------------
def break_job(job, rule):
    flags = {"spill": image.FLAG_SPILL, "reload": image.FLAG_RELOAD,
             "apriori": image.FLAG_APRIORI, "stream": image.FLAG_STREAM,
             "spill_reload": image.FLAG_SPILL | image.FLAG_RELOAD}
    if rule == "n_zero":
        job["n"] = 0
    elif rule == "n_big":
        job["n"] = 5
    elif rule == "m_below_n":
        job["m"] = job["n"] - 1
    elif rule == "m_big":
        job["m"] = 9
    elif rule == "n_value":
        job["n"] = job["invalid_value"]
    elif rule == "m_value":
        job["m"] = job["invalid_value"]
    elif rule == "rb_zero":
        job["rb_count"] = 0
    elif rule == "rb_past_end":
        job["rb_start"] = MAX_RB - job["rb_count"] + 1
    elif rule == "clip_zero":
        job["clip"] = 0
    elif rule == "clip_big":
        job["clip"] = 128
    elif rule == "span_zero":
        job["span"][0] = 0
    elif rule == "span_over_pam":
        job["span"][2 * job["n"] - 1] = radio.PAM_SIZE[job["mod"]] + 1
    elif rule == "span_product":
        for level in range(2 * job["n"]):
            job["span"][level] = radio.PAM_SIZE[job["mod"]]
    elif rule == "y_misaligned":
        job["y_base"] += 2
    elif rule == "llr_pitch_misaligned":
        job["llr_pitch"] += 1
    elif rule in flags:
        job["flags"] |= flags[rule]
    elif rule == "permute_spill":
        job["flags"] |= image.FLAG_PERMUTE | image.FLAG_SPILL
    elif rule == "permute_reload":
        job["flags"] |= image.FLAG_PERMUTE | image.FLAG_RELOAD
    elif rule == "permute_root_real":
        job["flags"] |= image.FLAG_PERMUTE
        job["span"][2 * job["n"] - 1] = 2
    elif rule == "permute_root_imag":
        job["flags"] |= image.FLAG_PERMUTE
        job["span"][2 * job["n"] - 2] = 2
    elif rule == "permute_leaves":
        # Smallest lower product that passes 64 leaves with the root cross
        pam = radio.PAM_SIZE[job["mod"]]
        job["flags"] |= image.FLAG_PERMUTE
        need = MAX_LEAVES // (pam + 1) + 1
        product = 1
        for level in range(2 * job["n"] - 2):
            job["span"][level] = 1
        for level in range(2 * job["n"] - 3, -1, -1):
            if product >= need:
                break
            job["span"][level] = min(pam, -(-need // product))
            product *= job["span"][level]
        if product < need:
            raise ValueError("rule permute_leaves needs more lower levels than N = %d gives"
                             % job["n"])
        job["span"][2 * job["n"] - 1] = 1
        job["span"][2 * job["n"] - 2] = 1
    else:
        raise ValueError("unknown invalid rule %r" % rule)


# ----------------------------------------------------------------------------
# Read errors of a job
# ----------------------------------------------------------------------------
def error_beat(job, spec):
    """Beat of an injected read error and the burst that must report it.

    A y error hits the second beat of the tile's run, which no other run
    shares. The run takes 25 beats at most (16 ports, unaligned), and its
    first burst starts at the run's first beat, or at the page boundary
    when the run crosses one before the error beat. A burst holds up to 16
    beats, so the error beat lies in that first burst.
    """
    tile = spec.get("tile", 0)
    if spec["what"] == "y":
        if job["m"] < 2:
            raise ValueError("a y read error needs M of 2 or more")
        symbol = spec.get("symbol", 0)
        start = (job["y_base"] + symbol * job["y_pitch"]
                 + 4 * image.SUBCARRIERS * job["m"] * tile)
        first = start & ~(image.BEAT_BYTES - 1)
        beat = first + image.BEAT_BYTES
        page = beat & ~(image.PAGE_BYTES - 1)
        return beat, max(first, page)
    if spec["what"] == "noise":
        beat = (job["noise_base"] + 4 * tile) & ~(image.BEAT_BYTES - 1)
        return beat, beat
    if spec["what"] in ("ctx_r", "ctx_y"):
        # The R block and the y' block of a tile are each read in bursts of
        # 16 beats that restart at every page
        if not job["reload"]:
            raise ValueError("a context read error needs a RELOAD job")
        tile_bytes, r_bytes, y_offset, y_bytes = context_layout(job["n"])
        tile_base = job["ctx_base"] + tile_bytes * tile
        if spec["what"] == "ctx_r":
            block, offset = tile_base, r_bytes * spec.get("subcarrier", 0)
        else:
            block = tile_base + y_offset
            offset = y_bytes * (image.SUBCARRIERS * spec.get("symbol", 0)
                                + spec.get("subcarrier", 0))
        beat = (block + offset) & ~(image.BEAT_BYTES - 1)
        burst = block
        while True:
            page_end = (burst | (image.PAGE_BYTES - 1)) + 1
            stop = min(burst + 16 * image.BEAT_BYTES, page_end)
            if beat < stop:
                return beat, burst
            burst = stop
    raise ValueError("unknown read error kind %r" % spec["what"])


def write_error_beat(job, spec):
    """Beat in the middle of one tile's LLR run of one symbol, or of the
    tile's y' records of one symbol for a spill."""
    if spec.get("what", "llr") == "spill":
        if not job["spill"]:
            raise ValueError("a spill write error needs a SPILL job")
        tile_bytes, _, y_offset, y_bytes = context_layout(job["n"])
        return (job["ctx_base"] + tile_bytes * spec.get("tile", 0) + y_offset
                + y_bytes * (image.SUBCARRIERS * spec.get("symbol", 0) + 6))
    q = radio.BITS_PER_SYMBOL[job["mod"]]
    run = image.SUBCARRIERS * job["n"] * q
    if run < 3 * image.BEAT_BYTES:
        raise ValueError("a write error needs an LLR run of 96 bytes or more")
    start = (job["llr_base"] + spec.get("symbol", 0) * job["llr_pitch"]
             + run * spec.get("tile", 0))
    return (start + run // 2) & ~(image.BEAT_BYTES - 1)


# ----------------------------------------------------------------------------
# Case
# ----------------------------------------------------------------------------
def build(case, seed, out, truth=False):
    rng = np.random.default_rng(seed)
    img = image.Image()
    alloc = image.Allocator(int(case.get("data_base", "0x3a00000000"), 0))
    ring_alloc = image.Allocator(int(case.get("ring_base", "0x0500000000"), 0))
    lines = ["# case %s seed %d" % (case.get("name", "unnamed"), seed)]

    # Rings
    rings = {}
    for ring in case.get("rings", [{"ring": 0}]):
        settings = dict(RING_DEFAULTS)
        settings.update(ring)
        entries = 1 << settings["size"]
        base = ring_alloc.take(image.DESC_BYTES * entries)
        cmpl = ring_alloc.take(image.CMPL_BYTES * entries)
        rings[settings["ring"]] = settings
        lines.append("ring %d %010x %d %010x %d" % (settings["ring"], base, settings["size"],
                                                   cmpl, settings["weight"]))

    sent = {}
    contexts = {}
    jobs = expand_groups(case.get("groups", []))
    if case.get("shuffle", False):
        order = rng.permutation(len(jobs))
        jobs = [jobs[i] for i in order]

    for ident, job in enumerate(jobs):
        if job["ring"] not in rings:
            raise ValueError("job %d uses ring %d, which the case does not set up"
                             % (ident, job["ring"]))
        rule = job["invalid"]
        if rule and rule not in INVALID_RULES:
            raise ValueError("unknown invalid rule %r" % rule)

        # A reload takes the shape of the job that spilled its context
        label = job["context"]
        if job["reload"] and label:
            if label not in contexts:
                raise ValueError("job %d reloads context %r before it is spilled"
                                 % (ident, label))
            for key in ("n", "m", "mod", "rb_count"):
                job[key] = contexts[label][key]

        if job["mod"] == "random":
            job["mod"] = int(rng.integers(0, 4))
        if job["m"] == "random":
            # From N to the port limit, or to 8 in the layer-permutation mode
            job["m"] = int(rng.integers(job["n"], (8 if job["permute"] else MAX_PORTS) + 1))
        if job["channel"] == "random":
            job["channel"] = ("iid", "exp")[int(rng.integers(0, 2))]
        if job["snr_db"] == "random":
            job["snr_db"] = float(rng.uniform(0.0, 30.0))
        job["span"] = spanning_vector(rng, job["span"], job["n"], job["mod"], job["permute"])
        if job["span_high"] == "noise":
            # Bytes of levels 2N and above in words 14 and 15 must be ignored
            low = max(8, 2 * job["n"])
            job["span"] = job["span"][:low] + [int(rng.integers(1, 256))
                                               for _ in range(image.SPAN_LEVELS - low)]
        elif job["span_high"] != "zero":
            raise ValueError("unknown span_high %r" % job["span_high"])
        job["clip"] = pick(rng, job["clip"], 1, 127)
        if job["reload"] and label and job["same_search"]:
            job["span"] = list(contexts[label]["span"])
            job["clip"] = contexts[label]["clip"]
        if job["format"] not in ("", "1.1"):
            raise ValueError("unknown descriptor format %r" % job["format"])
        if job["streams"] not in STREAM_SETS:
            raise ValueError("unknown stream set %r" % job["streams"])
        apriori, stream = STREAM_SETS[job["streams"]]
        job["apriori"] = job["apriori"] or apriori
        job["stream"] = job["stream"] or stream
        job["gain"] = pick(rng, job["gain"], 256, 4096)
        irq = pick(rng, job["irq"], 0, 1)
        job["flags"] = (image.FLAG_IRQ if irq else 0) | (image.FLAG_FENCE if job["fence"] else 0)
        for key, flag in (("spill", image.FLAG_SPILL), ("reload", image.FLAG_RELOAD),
                          ("apriori", image.FLAG_APRIORI), ("stream", image.FLAG_STREAM),
                          ("permute", image.FLAG_PERMUTE)):
            if job[key]:
                job["flags"] |= flag
        job["rb_start"] = pick(rng, job["rb_start"], 0, MAX_RB - job["rb_count"])
        job["cookie"] = (0xC0DE0000 | ident) ^ (int(rng.integers(0, 1 << 12)) << 16)

        place_job(rng, alloc, job)
        if job["spill"] or job["reload"]:
            if label and label in contexts:
                job["ctx_base"] = contexts[label]["ctx_base"]
            else:
                job["ctx_base"] = alloc.take(context_layout(job["n"])[0] * job["rb_count"],
                                             64 * int(rng.integers(0, 64)))
                if label:
                    contexts[label] = dict(job)
        bits = fill_job(rng, img, job)
        if bits is not None:
            sent["job%d" % ident] = bits
        if rule:
            if rule in ("n_value", "m_value") and job["invalid_value"] is None:
                raise ValueError("rule %s needs invalid_value" % rule)
            break_job(job, rule)

        words = image.descriptor_words(job)
        lines.append("job %d %d %s %s" % (ident, job["ring"], job["role"],
                                          " ".join("%08x" % w for w in words)))
        errors = job["write_error"]
        if errors:
            for spec in errors if isinstance(errors, list) else [errors]:
                lines.append("wrerr %d %010x %d" % (ident, write_error_beat(job, spec),
                                                   RESP_CODES[spec.get("resp", "slverr")]))
        errors = job["read_error"]
        if errors:
            for spec in errors if isinstance(errors, list) else [errors]:
                beat, burst = error_beat(job, spec)
                lines.append("joberr %d %010x %d %010x" % (ident, beat,
                                                          RESP_CODES[spec.get("resp", "slverr")],
                                                          burst))

    os.makedirs(out, exist_ok=True)
    img.save(os.path.join(out, "mem.hex"))
    with open(os.path.join(out, "jobs.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\nend\n")
    if truth:
        np.savez_compressed(os.path.join(out, "truth.npz"), **sent)
    return len(jobs)


def main():
    parser = argparse.ArgumentParser(description="Write the memory image and job list of a case.")
    parser.add_argument("case", help="case definition file (JSON)")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--truth", action="store_true",
                        help="also write the transmitted bits (truth.npz)")
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    count = build(case, args.seed, args.out, args.truth)
    print("gen_case: %s seed %d, %d jobs in %s" % (args.case, args.seed, count, args.out))


if __name__ == "__main__":
    main()
