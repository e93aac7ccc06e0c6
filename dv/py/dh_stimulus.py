"""Stimulus and result files shared by the accuracy harness, the C-model driver and the Python side.

Stimulus (text): a header line "MODULATION_HEX K T1 T2 TB CLIP SETS", then per set a line
"BEATS VECTORS", BEATS channel beats and VECTORS vectors, each "TDATA_HEX TUSER_HEX TLAST" with the port
layouts of the interface specification. Results: one output beat per line, "TDATA_HEX TKEEP_HEX
TUSER_HEX TLAST", in acceptance order.
"""
import numpy as np

from dh_channel import N_ANT, N_TONES, levels

TAG_MASK = 0xFFFF


def modulation_register(modulation):
    value = 0
    for stream, code in enumerate(modulation):
        value |= int(code) << (4 * stream)
    return value


def beat_hex(re, im):
    """Hex TDATA of rows of [antenna] integers: antenna r in bits [32r+31:32r], I low."""
    words = ((np.asarray(im, dtype=np.int64) & 0xFFFF) << 16) | (np.asarray(re, dtype=np.int64) & 0xFFFF)
    return ["".join(f"{int(word):08x}" for word in row[::-1]) for row in words]


def write_stimulus(path, channel_sets, config, first_tag=0):
    """Write sets in order; returns the tag of every vector."""
    modulation = channel_sets[0].modulation
    lines = [f"{modulation_register(modulation):x} {config['k']} {config['t1']} {config['t2']} {config['tb']} "
             f"{config['clip']} {len(channel_sets)}"]
    tags = []
    tag = first_tag
    for channel_set in channel_sets:
        if not np.array_equal(channel_set.modulation, modulation):
            raise ValueError("every set of one file must use the same modulation")
        tones = channel_set.h_re.shape[0]
        lines.append(f"{tones * N_ANT} {channel_set.vectors}")
        for tone in range(tones):
            columns = beat_hex(channel_set.h_re[tone].T, channel_set.h_im[tone].T)
            for column in range(N_ANT):
                user = tone | (column << 12) | (channel_set.nvar << 15)
                last = int(tone == tones - 1 and column == N_ANT - 1)
                lines.append(f"{columns[column]} {user:x} {last}")
        data = beat_hex(channel_set.y_re, channel_set.y_im)
        for vector in range(channel_set.vectors):
            user = int(channel_set.tone[vector]) | ((tag & TAG_MASK) << 12)
            last = int(vector == channel_set.vectors - 1)
            lines.append(f"{data[vector]} {user:x} {last}")
            tags.append(tag & TAG_MASK)
            tag += 1
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return tags


def read_results(path):
    """LLR lanes [beat, stream, 8] as signed integers, keep [beat, stream, 8], tuser, tlast."""
    llr = []
    keep = []
    user = []
    last = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if len(words) != 4:
                raise ValueError(f"{path}: bad line {line.strip()}")
            data = int(words[0], 16).to_bytes(N_ANT * 8, "little")
            llr.append(np.frombuffer(data, dtype=np.int8).astype(np.int64))
            mask = int(words[1], 16)
            keep.append([(mask >> lane) & 1 for lane in range(N_ANT * 8)])
            user.append(int(words[2], 16))
            last.append(int(words[3]))
    count = len(llr)
    return {
        "llr": np.array(llr, dtype=np.int64).reshape(count, N_ANT, 8),
        "keep": np.array(keep, dtype=np.int64).reshape(count, N_ANT, 8),
        "user": np.array(user, dtype=np.int64),
        "last": np.array(last, dtype=np.int64),
    }


def hard_decisions(llr, modulation):
    """Levels from the LLR signs: a negative LLR is bit 1; I bits in lanes 0..m-1, Q bits in m..2m-1,
    each axis's Gray label most significant bit first."""
    beats = llr.shape[0]
    level_i = np.zeros((beats, N_ANT), dtype=np.int64)
    level_q = np.zeros((beats, N_ANT), dtype=np.int64)
    for stream in range(N_ANT):
        bits = int(np.log2(levels(modulation[stream])))
        gray_i = np.zeros(beats, dtype=np.int64)
        gray_q = np.zeros(beats, dtype=np.int64)
        for lane in range(bits):
            gray_i = (gray_i << 1) | (llr[:, stream, lane] < 0)
            gray_q = (gray_q << 1) | (llr[:, stream, bits + lane] < 0)
        level_i[:, stream] = gray_to_level(gray_i)
        level_q[:, stream] = gray_to_level(gray_q)
    return level_i, level_q


def gray_to_level(gray):
    level = gray.copy()
    shift = gray >> 1
    while np.any(shift):
        level ^= shift
        shift >>= 1
    return level


def check_results(results, channel_sets, tags, first_bank=0):
    """Problems of a result file against its stimulus: count, order, tone, error code, keep, zero LLRs."""
    problems = []
    vectors = sum(channel_set.vectors for channel_set in channel_sets)
    if len(results["user"]) != vectors:
        return [f"{len(results['user'])} output beats for {vectors} vectors"]
    tones = np.concatenate([channel_set.tone for channel_set in channel_sets])
    lasts = np.concatenate([np.arange(channel_set.vectors) == channel_set.vectors - 1 for channel_set in channel_sets])
    banks = np.concatenate([np.full(channel_set.vectors, (first_bank + index) & 1)
                            for index, channel_set in enumerate(channel_sets)])
    user = results["user"]
    checks = [
        ("tone", (user & 0xFFF) != tones),
        ("tag", ((user >> 12) & TAG_MASK) != np.array(tags)),
        ("bank", ((user >> 28) & 1) != banks),
        ("error code", ((user >> 29) & 3) != 0),
        ("tlast", results["last"] != lasts),
    ]
    modulation = channel_sets[0].modulation
    lanes = np.arange(8)
    used = (lanes[None, :] < 2 * np.log2(levels(modulation))[:, None]).astype(np.int64)
    checks.append(("keep", np.any(results["keep"] != used[None], axis=(1, 2))))
    checks.append(("zero LLR on a used lane", np.any((results["llr"] == 0) & (used[None] == 1), axis=(1, 2))))
    checks.append(("LLR on an unused lane", np.any((results["llr"] != 0) & (used[None] == 0), axis=(1, 2))))
    for name, bad in checks:
        if np.any(bad):
            first = int(np.argmax(bad))
            problems.append(f"{name} wrong on {int(np.sum(bad))} beats, first beat {first}")
    return problems
