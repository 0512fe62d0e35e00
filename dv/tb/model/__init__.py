"""Reference model of Abbeyleix-TMU, written from the interface specification."""
from .fp import f16_bits_to_float, f32_to_f16_bits, to_bits
from .sample import SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD, SAMPLE_LOD
from .texture import Descriptor, Sampler, element_address, level_offsets
from .tmu import (
    BUS_ERROR,
    DATA_ERROR,
    DESC_ERROR,
    OK,
    XLATE_FAULT,
    MemoryView,
    Prediction,
    Record,
    Registers,
    SparseMemory,
    TmuModel,
)
