import math


def _round_ratio(numerator, denominator):
    # round(a / b) = floor(a / b + 1/2), exactly
    return (2 * numerator + denominator) // (2 * denominator)


def recip7_table():
    return [_round_ratio(2**17 * 256, 256 + 2 * i + 1) - 2**16 for i in range(128)]


def recip10_table():
    return [_round_ratio(2**17 * 2048, 2048 + 2 * x + 1) - 2**16 for x in range(1024)]


def log9_table():
    return [math.floor(2**16 * math.log2(1 + (2 * i + 1) / 1024) + 0.5) for i in range(512)]


def cdf_default_table():
    return [math.floor(32768 * math.erf(math.sqrt(j / 32)) + 0.5) for j in range(256)]


def log_unit_constant():
    return math.floor(2**16 * math.log2(0.0625 / (math.pi / 720) ** 2) + 0.5)


RECIP7 = recip7_table()
RECIP10 = recip10_table()
LOG9 = log9_table()
CDF_DEFAULT = cdf_default_table()
LOG_UNIT = log_unit_constant()
LOG_UNIT_FLOAT = math.log2(0.0625 / (math.pi / 720) ** 2)
