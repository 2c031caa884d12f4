def pack(words, rng=None, gap_percent=0, max_gap=0):
    """beats of (idle, last, data), two words a beat, the lower word first"""
    values = list(words) if words else [0]
    if len(values) % 2:
        values.append(0)
    beats = []
    count = len(values) // 2
    for i in range(count):
        idle = 0
        if rng is not None and i > 0 and rng.integers(0, 100) < gap_percent:
            idle = int(rng.integers(1, max_gap + 1))
        beats.append((idle, int(i == count - 1), values[2 * i] | values[2 * i + 1] << 64))
    return beats


def null_words(rng, count):
    """zero-pt words with random other fields, which the block ignores"""
    return [int(rng.integers(0, 1 << 48)) << 16 for _ in range(count)]


def sprinkle(rng, words, extra):
    """words with extra ones placed at random positions"""
    merged = list(words)
    for word in extra:
        merged.insert(int(rng.integers(0, len(merged) + 1)), word)
    return merged


def overlong_beats(rng, words, uniform, close, extra_beats=3):
    """beats that run past the forced close, the tlast beat later still, with the extra words
    drawn by uniform(rng, count)"""
    beats = pack(words)
    data = [b[2] for b in beats]
    for _ in range(extra_beats):
        pair = uniform(rng, 2)
        if rng.random() < 0.2:
            pair[1] = null_words(rng, 1)[0]
        data.append(pair[0] | pair[1] << 64)
    idles = [0] * len(data)
    cycle = 0
    for i in range(1, len(data)):
        idles[i] = int(rng.integers(0, 4))
        cycle += idles[i] + 1
    if cycle <= close:
        idles[-1] += close + 1 - cycle + int(rng.integers(0, 20))
    return [(idles[i], int(i == len(data) - 1), data[i]) for i in range(len(data))]
