"""FP8 E4M3 conversion and quantization self-tests."""

import ml_dtypes
import numpy as np

from sk_model import arith
from sk_model.formats import round_to_e4m3


def e4m3_value(code):
    """Value of one code from its fields, NaN for 0x7F and 0xFF."""
    sign = -1.0 if code & 0x80 else 1.0
    exponent = (code >> 3) & 0xF
    mantissa = code & 0x7
    if exponent == 0xF and mantissa == 0x7:
        return np.nan
    if exponent == 0:
        return sign * mantissa / 8 * 2.0**-6
    return sign * (1 + mantissa / 8) * 2.0 ** (exponent - 7)


def bf16(value):
    return int(np.array(value, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16))


def quantize(value, scale=1.0):
    scale_bits = np.uint32(np.array(scale, dtype=np.float32).view(np.uint32))
    return int(arith.e4m3_quant(np.uint16(bf16(value)), scale_bits))


def test_all_codes():
    codes = np.arange(256)
    converted = arith.e4m3_to_bf16(codes)
    expected = [e4m3_value(code) for code in codes]
    print("all 256 E4M3 codes to BF16 and back")
    for code in codes:
        value = expected[code]
        if np.isnan(value):
            assert converted[code] == 0x7FC0
            continue
        assert converted[code] == bf16(value), hex(code)
        assert round_to_e4m3(np.float32(value)) == code
    assert converted[0x80] == 0x8000
    assert (arith.e4m3_quant(converted, np.uint32(0x3F800000)) == np.where((codes & 0x7F) == 0x7F, 0x7F, codes)).all()


def test_quantization_specials():
    print("saturation, NaN, infinities")
    assert quantize(448.0) == 0x7E and quantize(-448.0) == 0xFE
    assert quantize(464.0) == 0x7E and quantize(480.0) == 0x7E and quantize(1e30) == 0x7E
    assert quantize(np.inf) == 0x7E and quantize(-np.inf) == 0xFE
    assert quantize(np.nan) == 0x7F and quantize(-np.nan) == 0x7F
    assert quantize(1e30, 1e30) == 0x7E
    assert quantize(0.0, np.inf) == 0x7F

    print("subnormals and zeros")
    assert quantize(2.0**-9) == 0x01
    assert quantize(2.0**-10) == 0x00
    assert quantize(-(2.0**-10)) == 0x80
    assert quantize(3 * 2.0**-10) == 0x02
    assert quantize(5 * 2.0**-10) == 0x02
    assert quantize(7 * 2.0**-10) == 0x04
    assert quantize(-0.0) == 0x80
    assert quantize(2.0**-7 * 15 / 8) == 0x08
    assert quantize(1e-30) == 0x00 and quantize(-1e-30) == 0x80

    print("ties to the even code")
    assert quantize(1.0625) == 0x38
    assert quantize(1.1875) == 0x3A
    assert quantize(1.3125) == 0x3A
    assert quantize(15.5) == 0x58
    assert quantize(400.0) == 0x7C and quantize(432.0) == 0x7E

    print("scale applied by an FP32 multiply first")
    assert quantize(3.0, 0.5) == quantize(1.5)
    assert quantize(1.0, 2.0**-130) == 0x00
    assert quantize(-1.0, 2.0**-130) == 0x80
    assert quantize(2.0**100, 2.0**100) == 0x7E


def test_random_quantization():
    rng = np.random.default_rng(21)
    values = (rng.standard_normal(1 << 16) * 50).astype(np.float32).astype(ml_dtypes.bfloat16)
    scale = np.float32(0.37)
    codes = arith.e4m3_quant(values.view(np.uint16), np.uint32(scale.view(np.uint32)))
    product = (values.astype(np.float32) * scale).astype(np.float32)
    expected = np.clip(product, -448, 448).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)
    print(f"{values.size} random values against ml_dtypes with clipping")
    assert (codes == expected).all()
