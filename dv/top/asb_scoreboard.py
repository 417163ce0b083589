# =============================================================================
# asb_scoreboard.py : per-channel packet comparison against the model
# =============================================================================

from dataclasses import dataclass, field

from asb_model.params import BEAT_BYTES


@dataclass
class ChannelScore:
    ch: int
    matched: int = 0
    cut: int = 0
    skipped_optional: int = 0
    tuser: int = 0
    errors: list = field(default_factory=list)


def _bit_errors(a, b):
    n = min(len(a), len(b))
    x = int.from_bytes(a[:n], "little") ^ int.from_bytes(b[:n], "little")
    return bin(x).count("1")


def _describe(pkt, exp):
    n = min(len(pkt.data), len(exp.data))
    first = next((i for i in range(n) if pkt.data[i] != exp.data[i]), n)
    return (f"block {exp.index} (superframe {exp.sf}, block {exp.blk}): received "
            f"{len(pkt.data)} bytes TUSER {int(pkt.tuser)}, expected {len(exp.data)} bytes "
            f"TUSER {int(exp.tuser)}, first difference at byte {first} (beat "
            f"{first // BEAT_BYTES}), {_bit_errors(pkt.data, exp.data)} bit errors")


def compare_channel(ch, received, expected):
    """Match received packets in order against the model's packets.

    A packet marked optional (around a loss of frame or a soft reset) may be
    missing, complete, or cut: closed early with TUSER, its beats before the
    closing one equal to the model's.
    """
    score = ChannelScore(ch)
    ei = 0
    # the model stops at its last whole superframe, later packets are not compared
    for k, pkt in enumerate(received[:len(expected)]):
        for err in pkt.errors:
            score.errors.append(f"packet {k}: {err}")
        while True:
            if ei >= len(expected):
                score.errors.append(f"packet {k}: received beyond the model's {len(expected)} packets")
                return score
            exp = expected[ei]
            if pkt.data == exp.data and pkt.tuser == exp.tuser:
                if any(b.user != exp.tuser for b in pkt.beats):
                    score.errors.append(f"packet {k}: TUSER not on every beat of block {exp.index}")
                score.matched += 1
                score.tuser += int(pkt.tuser)
                ei += 1
                break
            if exp.optional:
                body = b"".join(b.data for b in pkt.beats[:-1])
                if pkt.tuser and len(pkt.data) < len(exp.data) and exp.data.startswith(body):
                    score.cut += 1
                    ei += 1
                    break
                score.skipped_optional += 1
                ei += 1
                continue
            score.errors.append(f"packet {k}: mismatch, " + _describe(pkt, exp))
            ei += 1
            break
    return score


def check_beats(beats, channels):
    """Stream rules every beat must follow."""
    errors = []
    for b in beats:
        if b.dest not in channels:
            errors.append(f"cycle {b.cycle}: TDEST {b.dest} not in the map")
    return errors


def required_packets(expected, n):
    """The first n packets of the model that are not optional."""
    return [p for p in expected if not p.optional][:n]


def uncorr_bounds(packets, open_beats, start, end):
    """Lowest and highest UNCORR of a snapshot applied between cycles start and end.

    A packet with TUSER counts once its last beat has left before start, and
    never while its first beat is still to leave after end. The block is
    counted when its rows enter the egress buffer, ahead of its first beat,
    so a packet in delivery at the snapshot may count either way.
    """
    spans = [(p.first_cycle, p.last_cycle) for p in packets if p.tuser]
    if open_beats and open_beats[0].user:
        spans.append((open_beats[0].cycle, None))
    low = sum(1 for _, last in spans if last is not None and last < start)
    high = sum(1 for first, _ in spans if first <= end)
    return low, high
