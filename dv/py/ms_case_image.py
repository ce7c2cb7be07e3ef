# ============================================================================
# ms_case_image.py : memory image, placement and descriptor words
# ============================================================================

import numpy as np

BEAT_BYTES = 32
PAGE_BYTES = 4096
WINDOW_BYTES = 1 << 32
DESC_BYTES = 64
CMPL_BYTES = 32
SUBCARRIERS = 12
SYMBOLS = 14
ADDRESS_LIMIT = 1 << 40

# ----------------------------------------------------------------------------
# Descriptor fields (interface section 5.1)
# ----------------------------------------------------------------------------
FLAG_IRQ = 1 << 24
FLAG_FENCE = 1 << 25
FLAG_SPILL = 1 << 26
FLAG_RELOAD = 1 << 27
FLAG_APRIORI = 1 << 28
FLAG_STREAM = 1 << 29
FLAG_PERMUTE = 1 << 30


SPAN_LEVELS = 16


def span_word(span, first):
    return sum((span[first + l] & 0xFF) << (8 * l) for l in range(4))


def descriptor_words(job):
    words = [0] * 16
    words[0] = (job["rb_start"] & 0x1FF) | ((job["rb_count"] & 0x1FF) << 16)
    words[1] = ((job["n"] & 0xF) | ((job["m"] & 0xF) << 4) | ((job["mod"] & 0x3) << 8)
                | (((job["m"] >> 4) & 0x1) << 10) | ((job["clip"] & 0xFF) << 16) | job["flags"])
    span = list(job["span"]) + [0] * (SPAN_LEVELS - len(job["span"]))
    words[2] = span_word(span, 0)
    words[3] = span_word(span, 4)
    words[4] = job["cookie"]
    words[5] = job["y_base"] & 0xFFFFFFFF
    words[6] = job["llr_base"] & 0xFFFFFFFF
    words[7] = job["h_base"] & 0xFFFFFFFF
    words[8] = job["noise_base"] & 0xFFFFFFFF
    words[9] = job["ctx_base"] & 0xFFFFFFFF
    words[10] = ((job["y_base"] >> 32) | ((job["llr_base"] >> 32) << 8)
                 | ((job["h_base"] >> 32) << 16) | ((job["noise_base"] >> 32) << 24))
    words[11] = job["ctx_base"] >> 32
    words[12] = job["y_pitch"] & 0xFFFFFFFF
    words[13] = job["llr_pitch"] & 0xFFFFFFFF
    words[14] = span_word(span, 8)
    words[15] = span_word(span, 12)

    # Release 1.1 wrote N in bits 2:0 and left word 1 bit 10 and words 14
    # and 15 at zero
    if job.get("format") == "1.1":
        words[1] &= ~((1 << 3) | (1 << 10))
        words[14] = 0
        words[15] = 0

    # Fields set on purpose, reserved bits included: word, lowest bit,
    # width and value
    for word, lsb, width, value in job.get("poke", []):
        mask = ((1 << width) - 1) << lsb
        words[word] = (words[word] & ~mask) | ((value << lsb) & mask)
    return [w & 0xFFFFFFFF for w in words]


# ----------------------------------------------------------------------------
# Sparse image
# ----------------------------------------------------------------------------
class Image:
    def __init__(self):
        self.beats = {}

    def write_bytes(self, address, data):
        data = bytes(data)
        if address < 0 or address + len(data) > ADDRESS_LIMIT:
            raise ValueError("image write outside the 40-bit space at %#x" % address)
        offset = 0
        while offset < len(data):
            beat = (address + offset) & ~(BEAT_BYTES - 1)
            first = (address + offset) - beat
            count = min(BEAT_BYTES - first, len(data) - offset)
            content, mask = self.beats.get(beat, (bytearray(BEAT_BYTES), 0))
            content[first:first + count] = data[offset:offset + count]
            mask |= ((1 << count) - 1) << first
            self.beats[beat] = (content, mask)
            offset += count

    def write_words(self, address, words):
        self.write_bytes(address, np.asarray(words, dtype="<u4").tobytes())

    def save(self, path):
        with open(path, "w") as handle:
            for beat in sorted(self.beats):
                content, mask = self.beats[beat]
                value = int.from_bytes(bytes(content), "little")
                handle.write("%010x %08x %064x\n" % (beat, mask, value))


# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
class Allocator:
    """Bump allocator. Every block starts on a fresh page plus an offset."""

    def __init__(self, base):
        self.next = base

    def take(self, size, offset=0):
        start = ((self.next + PAGE_BYTES - 1) // PAGE_BYTES) * PAGE_BYTES + offset
        self.next = start + size + BEAT_BYTES
        if self.next > ADDRESS_LIMIT:
            raise ValueError("case does not fit below 2^40")
        return start

    def straddle(self, size, before):
        """A block that starts before bytes below the next 2^32 boundary."""
        start = ((self.next + before + WINDOW_BYTES - 1) // WINDOW_BYTES) * WINDOW_BYTES - before
        self.next = start + size + BEAT_BYTES
        if self.next > ADDRESS_LIMIT:
            raise ValueError("case does not fit below 2^40")
        return start
