"""Reference model of the derotator: NCO contexts, stamps and expected samples."""

import numpy as np

PHASE_MODULUS = 1 << 32
MASK = PHASE_MODULUS - 1

JOB_FIELDS = {
    "kind": (0, 1),
    "pass_odd": (1, 1),
    "copy": (2, 1),
    "buffer": (3, 2),
    "channel": (5, 4),
    "type": (9, 2),
    "size": (11, 2),
    "order": (13, 3),
    "generation": (16, 2),
    "restart": (18, 1),
    "shift": (19, 4),
    "cp": (23, 10),
    "symbol": (33, 16),
    "start_count": (49, 32),
    "reorder_base": (81, 12),
    "epoch": (93, 4),
    "frequency": (97, 32),
}
STAMP_LOW = 93
KIND_RECORD = 0
KIND_ANALYSIS = 1


def pack_job(job):
    value = 0
    for name, (low, width) in JOB_FIELDS.items():
        field = job.get(name, 0)
        assert 0 <= field < (1 << width), (name, field)
        value |= field << low
    return value


def unpack_job(value):
    return {name: (value >> low) & ((1 << width) - 1) for name, (low, width) in JOB_FIELDS.items()}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def words_of(size_code):
    return 128 << size_code


def feeder_order(size_code):
    """Word indices in the order the feeder presents them."""
    words = words_of(size_code)
    quarter = words // 2
    order = []
    for step in range(words):
        order.append(step // 2 if step % 2 == 0 else (step - 1) // 2 + quarter)
    return order


def pack_record_word(sample_even, sample_odd):
    value = 0
    for position, sample in enumerate((sample_even, sample_odd)):
        i_part = int(sample.real) & 0xFFFF
        q_part = int(sample.imag) & 0xFFFF
        value |= (i_part | (q_part << 16)) << (32 * position)
    return value


def pack_analysis_word(sample_even, sample_odd):
    value = 0
    for position, sample in enumerate((sample_even, sample_odd)):
        i_part = int(sample.real) & 0x3FFFF
        q_part = int(sample.imag) & 0x3FFFF
        value |= (i_part | (q_part << 18)) << (36 * position)
    return value


def unpack_rotated_word(value):
    samples = []
    for position in range(2):
        sample = (value >> (36 * position)) & ((1 << 36) - 1)
        samples.append(complex(signed(sample, 18), signed(sample >> 18, 18)))
    return samples


def norm_shift(peak):
    """Input normalization shift from the peak of max(|I|, |Q|)."""
    if peak == 0:
        return 15
    return min(max(15 - (peak.bit_length() - 1), 0), 15)


class DerotatorModel:
    """NCO contexts, stepped in cycle order: writes of a cycle, then a job start."""

    def __init__(self, channels=16, buffers=4):
        self.channels = channels
        self.buffers = buffers
        self.reset()

    def reset(self):
        self.frequency = [0] * self.channels
        self.pending = [None] * self.channels
        self.mark_phase = [0] * self.channels
        self.mark_count = [0] * self.channels
        self.epoch = [0] * self.channels
        self.buffer_frequency = [0] * self.buffers
        self.buffer_epoch = [0] * self.buffers

    def writes(self, host=None, estimate=None, raise_channel=None):
        raised = set()
        if host is not None:
            channel, value = host
            self.pending[channel] = value
        if estimate is not None:
            # (channel, value) or (channel, value, raise flag); the flag defaults to set
            channel, value = estimate[:2]
            self.pending[channel] = value
            if len(estimate) < 3 or estimate[2]:
                raised.add(channel)
        if raise_channel is not None:
            raised.add(raise_channel)
        for channel in raised:
            self.epoch[channel] = (self.epoch[channel] + 1) & 0xF

    def start(self, job):
        """Returns the job constants: phase of useful sample 0, step per sample, stamps."""
        if job["kind"] == KIND_ANALYSIS:
            buffer = job["buffer"]
            if job["pass_odd"]:
                step = 1 << (23 - job["size"])
            else:
                step = 0
            return {
                "phase0": 0,
                "step": step,
                "identity": not job["pass_odd"],
                "stamp_frequency": self.buffer_frequency[buffer],
                "stamp_epoch": self.buffer_epoch[buffer],
            }
        channel = job["channel"]
        if job["restart"]:
            mark = 0
        else:
            distance = (job["start_count"] - self.mark_count[channel]) & MASK
            mark = (self.mark_phase[channel] + self.frequency[channel] * distance) & MASK
        frequency = self.frequency[channel]
        if self.pending[channel] is not None:
            frequency = self.pending[channel]
            self.pending[channel] = None
        self.frequency[channel] = frequency
        self.mark_phase[channel] = mark
        self.mark_count[channel] = job["start_count"]
        if job["copy"]:
            self.buffer_frequency[job["buffer"]] = frequency
            self.buffer_epoch[job["buffer"]] = self.epoch[channel]
        return {
            "phase0": (mark + frequency * job["cp"]) & MASK,
            "step": frequency,
            "identity": False,
            "stamp_frequency": frequency,
            "stamp_epoch": self.epoch[channel],
        }


def expected_samples(job, constants, index, samples):
    """Double-precision derotated samples of one word (before rounding)."""
    result = []
    for offset, sample in enumerate(samples):
        number = 2 * index + offset
        if constants["identity"]:
            result.append(complex(sample))
            continue
        if job["kind"] == KIND_ANALYSIS:
            angle = np.pi * number / (256 << job["size"])
            result.append(complex(sample) * np.exp(-1j * angle))
            continue
        phase = (constants["phase0"] + constants["step"] * number) & MASK
        angle = 2.0 * np.pi * phase / PHASE_MODULUS
        result.append(complex(sample) * (2.0 ** job["shift"]) * np.exp(-1j * angle))
    return result
