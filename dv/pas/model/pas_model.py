# =============================================================================
# pas_model.py : transaction-level model of both Assabet-PAS paths
# =============================================================================

from dataclasses import dataclass, field

from pas_code import bits_per_block, dematch, match

FRAME_GROUPS_MAX = 4095


# -----------------------------------------------------------------------------
# Settings of one frame
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class PasConfig:
    n: int = 128
    group_bits: int = 640
    w: int = 32
    m: int = 1
    bypass: bool = False

    def __post_init__(self):
        if self.n < 2 or self.n % 2 or self.group_bits % self.n or self.group_bits % 8:
            raise ValueError(f"no build with N = {self.n} and GROUP_BITS = {self.group_bits}")
        if not 1 <= self.w <= self.n // 2:
            raise ValueError(f"weight {self.w} outside 1..{self.n // 2}")
        if not 1 <= self.m <= FRAME_GROUPS_MAX:
            raise ValueError(f"FRAME_GROUPS {self.m} outside 1..{FRAME_GROUPS_MAX}")

    @property
    def lanes(self):
        return self.group_bits // self.n

    @property
    def k(self):
        return bits_per_block(self.n, self.w, self.bypass)

    @property
    def group_client_bits(self):
        return self.lanes * self.k

    @property
    def beat_bytes(self):
        return self.group_bits // 8

    @property
    def frame_bits(self):
        return self.group_client_bits * self.m

    @property
    def frame_bytes(self):
        return -(-self.frame_bits // 8)

    @property
    def fill_block(self):
        return 0 if self.bypass else (1 << self.w) - 1


def mask(width):
    return (1 << width) - 1


# -----------------------------------------------------------------------------
# Beats
# -----------------------------------------------------------------------------
@dataclass
class ClientBeat:
    tdata: int
    tkeep: int
    tlast: bool = False
    tuser: int = 0


@dataclass
class LineBeat:
    tdata: int
    tlast: bool = False
    tuser: int = 0


def packet_beats(data, group_bits=640):
    """Client beats of a packet of whole bytes, TKEEP marking the last beat."""
    beat_bytes = group_bits // 8
    if not data:
        raise ValueError("a packet holds at least one byte")
    beats = []
    for start in range(0, len(data), beat_bytes):
        chunk = data[start:start + beat_bytes]
        beats.append(ClientBeat(int.from_bytes(chunk, "little"), mask(len(chunk))))
    for beat in beats[:-1]:
        beat.tkeep = mask(beat_bytes)
    beats[-1].tlast = True
    return beats


def beat_byte_count(beat, beat_bytes, last):
    if not last:
        return beat_bytes
    if beat.tkeep & 1 == 0:
        raise ValueError("a TLAST beat must mark byte 0")
    if beat.tkeep & (beat.tkeep + 1):
        raise ValueError(f"TKEEP {beat.tkeep:#x} is not contiguous from byte 0")
    return bin(beat.tkeep).count("1")


def packet_bytes(beats, group_bits=640):
    """Bytes of a packet, as TKEEP of its TLAST beat marks them."""
    beat_bytes = group_bits // 8
    data = bytearray()
    for position, beat in enumerate(beats):
        count = beat_byte_count(beat, beat_bytes, beat.tlast or position == len(beats) - 1)
        data += (beat.tdata & mask(8 * count)).to_bytes(count, "little")
    return bytes(data)


# -----------------------------------------------------------------------------
# Groups
# -----------------------------------------------------------------------------
def group_indices(config, bits, group):
    """Indices of one group cut from the frame's client bits."""
    base = config.group_client_bits * group
    return [(bits >> (base + config.k * lane)) & mask(config.k) for lane in range(config.lanes)]


def pack_blocks(config, blocks):
    value = 0
    for lane, block in enumerate(blocks):
        value |= block << (config.n * lane)
    return value


def unpack_blocks(config, tdata):
    return [(tdata >> (config.n * lane)) & mask(config.n) for lane in range(config.lanes)]


def match_group(config, indices):
    return [match(index, config.n, config.w, config.bypass) for index in indices]


def dematch_group(config, blocks):
    return [dematch(block, config.n, config.w, config.k, config.bypass) for block in blocks]


# -----------------------------------------------------------------------------
# Transmit path
# -----------------------------------------------------------------------------
@dataclass
class TxFrame:
    beats: list
    length_error: bool
    counters: dict = field(default_factory=dict)

    @property
    def events(self):
        return {"TX_LEN_ERR"} if self.length_error else set()


def tx_frame(config, beats, complete=True, issued=None):
    """Amplitude beats of one transmit frame.

    beats are the client beats accepted for the frame, the last with TLAST
    unless complete is False. issued, when given, is the number of groups
    issued before a soft reset, and the rest of the frame is fill. With no
    group issued nothing leaves, but an accepted packet of wrong length is
    still counted and raises its event.
    """
    beat_bytes = config.beat_bytes
    frame_bytes = config.frame_bytes

    # bytes taken up to byte B
    received = 0
    bits = 0
    for position, beat in enumerate(beats):
        last = position == len(beats) - 1
        if received >= frame_bytes:
            continue
        count = beat_byte_count(beat, beat_bytes, beat.tlast and last)
        take = min(count, frame_bytes - received)
        bits |= (beat.tdata & mask(8 * take)) << (8 * received)
        received += count
    received_total = sum(beat_byte_count(b, beat_bytes, b.tlast and i == len(beats) - 1)
                         for i, b in enumerate(beats))
    bits &= mask(config.frame_bits)

    # long is known at the beat that brings byte B without TLAST
    if not beats:
        length_error = False
    elif complete:
        length_error = received_total != frame_bytes
    else:
        length_error = received_total >= frame_bytes

    if issued is None:
        issued = config.m
    if not 0 <= issued <= config.m:
        raise ValueError(f"{issued} groups issued of {config.m}")
    if issued == 0:
        return TxFrame([], length_error, {"TX_FRAMES": 0, "TX_GROUPS": 0, "TX_LEN_ERR": int(length_error)})
    filled = issued < config.m

    out = []
    for group in range(config.m):
        if group < issued:
            blocks = match_group(config, group_indices(config, bits, group))
        else:
            blocks = [config.fill_block] * config.lanes
        last = group == config.m - 1
        out.append(LineBeat(pack_blocks(config, blocks), last,
                            int(last and (length_error or filled))))

    counters = {"TX_FRAMES": 1, "TX_GROUPS": config.m, "TX_LEN_ERR": int(length_error)}
    return TxFrame(out, length_error, counters)


def tx_payload(config, data):
    """Client packet that carries the given frame bits exactly, as beats."""
    return packet_beats(data.to_bytes(config.frame_bytes, "little"), config.group_bits)


# -----------------------------------------------------------------------------
# Receive path
# -----------------------------------------------------------------------------
@dataclass
class RxFrame:
    beats: list
    data: bytes
    groups: int
    length_error: bool
    counters: dict = field(default_factory=dict)


def rx_frame(config, beats, complete=True, issued=None):
    """Client packet of one receive frame.

    beats are the amplitude beats accepted for the frame, the last with TLAST
    unless complete is False. issued, when given, is the number of groups
    issued before a soft reset, and the rest of the frame is zero fill.
    """
    if complete:
        length_error = len(beats) != config.m
    else:
        length_error = len(beats) >= config.m
    groups = min(len(beats), config.m)

    filled = False
    if issued is not None:
        if not 0 <= issued <= groups:
            raise ValueError(f"{issued} groups issued of {groups} received")
        if issued == 0:
            return RxFrame([], b"", 0, False, rx_counters(0, False, 0, 0, 0, 0))
        if issued < config.m and not (complete and issued == groups):
            filled = True
            groups = config.m
    else:
        issued = groups

    # client bits and the bit ranges of bad blocks
    k = config.k
    bits = 0
    bad_ranges = []
    invalid = out_of_range = flagged = 0
    for group in range(issued):
        beat = beats[group]
        results = dematch_group(config, unpack_blocks(config, beat.tdata))
        for lane, (value, is_invalid, is_out) in enumerate(results):
            start = config.group_client_bits * group + k * lane
            bits |= value << start
            invalid += is_invalid
            out_of_range += is_out
            if is_invalid or is_out or beat.tuser:
                bad_ranges.append((start, start + k))
        flagged += config.lanes if beat.tuser else 0

    # client beats
    total_bits = config.group_client_bits * groups
    total_bytes = -(-total_bits // 8)
    data = (bits & mask(total_bits)).to_bytes(total_bytes, "little")
    error = length_error or filled or bool(bad_ranges)
    out = []
    for start in range(0, total_bytes, config.beat_bytes):
        chunk = data[start:start + config.beat_bytes]
        low, high = 8 * start, 8 * (start + config.beat_bytes)
        marked = any(a < high and b > low for a, b in bad_ranges)
        last = start + config.beat_bytes >= total_bytes
        tuser = int(marked) | (int(last and error) << 1)
        out.append(ClientBeat(int.from_bytes(chunk, "little"), mask(len(chunk)), last, tuser))

    counters = rx_counters(groups, length_error, invalid, out_of_range, flagged, 1)
    return RxFrame(out, data, groups, length_error, counters)


def rx_counters(groups, length_error, invalid, out_of_range, flagged, frames):
    return {"RX_FRAMES": frames, "RX_GROUPS": groups, "RX_LEN_ERR": int(length_error),
            "RX_INVALID": invalid, "RX_RANGE": out_of_range, "RX_FLAGGED": flagged}

