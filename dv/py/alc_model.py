# ============================================================================
# alc_model.py : ctypes binding of the bit-true model
# ============================================================================

import ctypes
import os

import numpy as np

# ============================================================================
# Library
# ============================================================================

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFAULT_LIB = os.path.join(ROOT, "build", "model", "libalc_model.so")

STATUS = {
    0x00: "OK",
    0x01: "NOT_CONVERGED",
    0x10: "BAD_LENGTH",
    0x11: "PROFILE_DISABLED",
    0x12: "BAD_MASK",
    0x13: "BAD_ITER",
    0x14: "BAD_REPLICA",
    0x15: "BAD_LLR_FORMAT",
    0x16: "BAD_MODE",
    0x17: "BAD_CODE",
    0x18: "BAD_PERMUTATION",
    0x19: "BAD_CIRCULATION",
    0x1A: "BAD_ADDRESS",
}

STREAMS = 6

_lib = None


def library(path=None):
    global _lib
    if _lib is not None:
        return _lib
    lib = ctypes.CDLL(path or os.environ.get("ALC_MODEL_LIB", DEFAULT_LIB))
    ptr = ctypes.c_void_p
    u8p = np.ctypeslib.ndpointer(np.uint8, flags="C_CONTIGUOUS")
    i8p = np.ctypeslib.ndpointer(np.int8, flags="C_CONTIGUOUS")
    i16p = np.ctypeslib.ndpointer(np.int16, flags="C_CONTIGUOUS")
    signatures = {
        "alc_new": (ptr, []),
        "alc_free": (None, [ptr]),
        "alc_clear_job": (None, [ptr]),
        "alc_prof_set": (ctypes.c_int, [ptr, ctypes.c_char_p, ctypes.c_int, ctypes.c_int64]),
        "alc_desc_set": (ctypes.c_int, [ptr, ctypes.c_char_p, ctypes.c_int64]),
        "alc_result_get": (ctypes.c_int, [ptr, ctypes.c_char_p, ctypes.POINTER(ctypes.c_int64)]),
        "alc_prof_dvbrcs": (None, [ptr] + [ctypes.c_int] * 5),
        "alc_validate": (ctypes.c_int, [ptr, ctypes.c_int]),
        "alc_encode": (ctypes.c_int, [ptr]),
        "alc_derm": (None, [ptr]),
        "alc_decode": (ctypes.c_int, [ptr]),
        "alc_stream_bytes": (ctypes.c_int, [ptr]),
        "alc_stream_pack": (ctypes.c_int, [ptr, ctypes.c_int, u8p, ctypes.c_int]),
        "alc_set_info": (None, [ptr, u8p, ctypes.c_int]),
        "alc_get_cw": (None, [ptr, u8p, ctypes.c_int]),
        "alc_set_chan": (None, [ptr, i8p, ctypes.c_int]),
        "alc_set_rx": (None, [ptr, ctypes.c_int, i16p, ctypes.c_int]),
        "alc_get_chan": (None, [ptr, i8p, ctypes.c_int]),
        "alc_get_dec": (None, [ptr, ctypes.c_int, u8p, ctypes.c_int]),
        "alc_get_ext": (None, [ptr, ctypes.c_int, i8p, ctypes.c_int]),
        "alc_get_code": (None, [ptr, u8p, ctypes.c_int]),
        "alc_get_out": (ctypes.c_int, [ptr, ctypes.c_int, u8p, ctypes.c_int]),
        "alc_set_check_bound": (None, [ptr, ctypes.c_int]),
    }
    for name, (restype, argtypes) in signatures.items():
        func = getattr(lib, name)
        func.restype = restype
        func.argtypes = argtypes
    _lib = lib
    return lib


# ============================================================================
# Job context
# ============================================================================


class Model:
    """One job context of the bit-true model."""

    def __init__(self, path=None):
        self.lib = library(path)
        self.ctx = self.lib.alc_new()
        if not self.ctx:
            raise MemoryError("alc_new failed")

    def __del__(self):
        if getattr(self, "ctx", None):
            self.lib.alc_free(self.ctx)
            self.ctx = None

    # fields

    def prof(self, field, value, index=0):
        if self.lib.alc_prof_set(self.ctx, field.encode(), index, int(value)) != 0:
            raise KeyError(f"profile field {field}[{index}]")

    def desc(self, field, value):
        if self.lib.alc_desc_set(self.ctx, field.encode(), int(value)) != 0:
            raise KeyError(f"descriptor field {field}")

    def result(self, field):
        value = ctypes.c_int64()
        if self.lib.alc_result_get(self.ctx, field.encode(), ctypes.byref(value)) != 0:
            raise KeyError(f"result field {field}")
        return value.value

    def record(self):
        names = ("status", "half_iters", "crc_checked", "crc_pass", "crc_value",
                 "enc_end_err", "chan_errors", "s0n1", "s0n2", "sc1", "sc2", "bound_errors")
        return {name: self.result(name) for name in names}

    def dvbrcs(self, n, p0, p1, p2, p3):
        self.lib.alc_prof_dvbrcs(self.ctx, n, p0, p1, p2, p3)

    def check_bound(self, enable):
        self.lib.alc_set_check_bound(self.ctx, 1 if enable else 0)

    # job steps

    def validate(self, max_couples=2048):
        return self.lib.alc_validate(self.ctx, max_couples)

    def encode(self, info):
        info = np.ascontiguousarray(info, dtype=np.uint8)
        self.lib.alc_set_info(self.ctx, info, len(info))
        if self.lib.alc_encode(self.ctx) != 0:
            raise ValueError("encoder: circulation row invalid")
        bits = np.zeros(len(info) * STREAMS, dtype=np.uint8)
        self.lib.alc_get_cw(self.ctx, bits, len(info))
        return bits.reshape(len(info), STREAMS)

    def set_chan(self, values):
        values = np.ascontiguousarray(values, dtype=np.int8).reshape(-1)
        self.lib.alc_set_chan(self.ctx, values, len(values) // STREAMS)

    def set_rx(self, replica, values):
        values = np.ascontiguousarray(values, dtype=np.int16).reshape(-1)
        self.lib.alc_set_rx(self.ctx, replica, values, len(values) // STREAMS)

    def derm(self):
        self.lib.alc_derm(self.ctx)

    def chan(self, n):
        values = np.zeros(n * STREAMS, dtype=np.int8)
        self.lib.alc_get_chan(self.ctx, values, n)
        return values.reshape(n, STREAMS)

    def decode(self):
        return self.lib.alc_decode(self.ctx)

    def decisions(self, n, half_iter=0):
        z = np.zeros(n, dtype=np.uint8)
        self.lib.alc_get_dec(self.ctx, half_iter, z, n)
        return z

    def extrinsics(self, n, half_iter):
        llr = np.zeros(n * 3, dtype=np.int8)
        self.lib.alc_get_ext(self.ctx, half_iter, llr, n)
        return llr.reshape(n, 3)

    def code(self, n):
        bits = np.zeros(n * STREAMS, dtype=np.uint8)
        self.lib.alc_get_code(self.ctx, bits, n)
        return bits.reshape(n, STREAMS)

    def output(self, which):
        buf = np.zeros(2048 * STREAMS // 8 + 16, dtype=np.uint8)
        size = self.lib.alc_get_out(self.ctx, which, buf, len(buf))
        return buf[:max(size, 0)].copy()

    def stream(self, replica):
        buf = np.zeros(2048 * STREAMS + 16, dtype=np.uint8)
        size = self.lib.alc_stream_pack(self.ctx, replica, buf, len(buf))
        return buf[:max(size, 0)].copy()


# ============================================================================
# DVB-RCS reference profile
# ============================================================================

DVBRCS_PERM = {48: (11, 24, 0, 24), 752: (19, 376, 224, 600)}

# mask index of each reference rate in alc_prof_dvbrcs
DVBRCS_MASK = {"1/3": 0, "4/5": 1, "6/7": 2}


def dvbrcs_model(n, mask=0, iterations=6, path=None):
    model = Model(path)
    model.dvbrcs(n, *DVBRCS_PERM[n])
    for field, value in (("n", n), ("mask", mask), ("iterations", iterations),
                         ("llr_width", 6), ("lsb_scale", 8), ("replicas", 1),
                         ("reenc_mode", 1)):
        model.desc(field, value)
    return model
