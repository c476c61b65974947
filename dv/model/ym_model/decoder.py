# Layered min-sum decoder

from dataclasses import dataclass, field

import numpy as np

from . import crc, tables

APP_MAX = 127
C2V_MAX = 31
BIG = 1 << 12


@dataclass
class DecodeResult:
    bits: np.ndarray
    crc_ok: bool
    iters: int
    passed: bool
    verdicts: list = field(default_factory=list)
    history: list = field(default_factory=list)     # (bits, crc_ok) after each iteration
    pre_run: int = 0                                # pre-iterations that ran without passing
    full_iters: int = 0                             # 0 when a pre-iteration passed
    states: dict = field(default_factory=dict)      # iteration count -> DecoderState, when kept


@dataclass
class DecoderState:
    """APP of the kernel columns and c2v of every extension row, after one iteration.

    c2v_ext holds row r's message to its extension column in the row's own lane order,
    zero for a row that has not run in the block.
    """
    app: np.ndarray
    c2v_ext: np.ndarray


class _Row:
    def __init__(self, bg, zc, row, shift_table):
        columns = tables.row_columns(bg)[row]
        kernel = tables.KERNEL_COLS[bg]
        lanes = np.arange(zc)
        self.row = row
        self.kcols = np.array([c for c in columns if c < kernel], dtype=np.int64)
        self.kidx = (lanes[None, :] + shift_table[row, self.kcols][:, None]) % zc
        self.ext = None
        if row >= tables.CORE_ROWS:
            self.ext = tables.ext_column(bg, row)
            self.eidx = (lanes + shift_table[row, self.ext]) % zc


class BlockDecoder:
    """One code block: APP of the kernel columns and c2v of every row."""

    def __init__(self, bg, zc, kprime, crc_kind, offset_ms=0, ms_offset=0, order_source="auto"):
        self.bg = bg
        self.zc = zc
        self.kprime = kprime
        self.crc_kind = crc_kind
        self.offset_ms = offset_ms
        self.ms_offset = ms_offset
        self.order_source = order_source
        table = tables.shifts(bg, zc)
        self.rows = [_Row(bg, zc, r, table) for r in range(tables.ROWS[bg])]
        self.lanes = np.arange(zc)

    def scale(self, mag):
        if self.offset_ms:
            return np.minimum(C2V_MAX, np.maximum(0, mag - self.ms_offset))
        return np.minimum(C2V_MAX, (3 * mag) >> 2)

    def _layer(self, row, state):
        app, c2v, ch, written = state["app"], state["c2v"], state["ch"], state["written"]
        info = self.rows[row]
        lanes = self.lanes
        app_rows = app[info.kcols[:, None], info.kidx]
        v2c = np.clip(app_rows - c2v[row], -APP_MAX, APP_MAX)
        if info.ext is not None:
            ch_ext = ch[info.ext, info.eidx]
            v2c_all = np.vstack([v2c, ch_ext[None, :]])
        else:
            v2c_all = v2c

        # Minimum search and sign product
        mag = np.abs(v2c_all)
        first = np.argmin(mag, axis=0)
        min1 = mag[first, lanes]
        rest = mag.copy()
        rest[first, lanes] = BIG
        min2 = rest.min(axis=0)
        negative = v2c_all < 0
        product = np.bitwise_xor.reduce(negative, axis=0)

        # New check-to-variable messages
        index = np.arange(v2c_all.shape[0])[:, None]
        out_mag = np.where(index == first[None, :], self.scale(min2)[None, :], self.scale(min1)[None, :])
        out_neg = negative ^ product[None, :]
        c2v_new = np.where(out_neg, -out_mag, out_mag)

        # Kernel write-back
        degree = len(info.kcols)
        app_new = np.clip(v2c + c2v_new[:degree], -APP_MAX, APP_MAX)
        hd_new = app_new < 0
        parity = np.bitwise_xor.reduce(hd_new, axis=0)
        if info.ext is not None:
            parity = parity ^ ((ch_ext + c2v_new[degree]) < 0)
        hd_old = app_rows < 0
        seen = written[info.kcols]
        if np.any((hd_old != hd_new)[seen]):
            state["changed"] = True
        written[info.kcols] = True
        app[info.kcols[:, None], info.kidx] = app_new
        c2v[row] = c2v_new[:degree]
        if info.ext is not None:
            state["c2v_ext"][row] = c2v_new[degree]
        return not parity.any()

    def _iteration(self, rows, state):
        state["written"][:] = False
        state["changed"] = False
        rows_ok = True
        for row in rows:
            rows_ok &= self._layer(row, state)
        bits = self.hard_bits(state["app"])
        crc_ok = crc.check(bits, self.crc_kind)
        return rows_ok and not state["changed"] and crc_ok, bits, crc_ok

    def hard_bits(self, app):
        return (app[:tables.INFO_COLS[self.bg]] < 0).astype(np.uint8).ravel()[:self.kprime]

    @staticmethod
    def _snapshot(state):
        return DecoderState(state["app"].astype(np.int8), state["c2v_ext"].astype(np.int8))

    def decode(self, ch, active_ext, early_term, max_iter, pre_iter=0, kernel_final=False, keep="none"):
        """ch is (base-graph columns, Zc) with punctured columns 0 and 1 zero.

        keep is "none", "last" (the state after the last iteration that ran) or "all" (the
        state after every iteration), for the soft-output export.
        """
        if keep not in ("none", "last", "all"):
            raise ValueError(f"keep {keep!r} is not none, last or all")
        kernel = tables.KERNEL_COLS[self.bg]
        state = {
            "ch": np.asarray(ch, dtype=np.int32),
            "app": np.array(ch[:kernel], dtype=np.int32),
            "c2v": [np.zeros((len(r.kcols), self.zc), dtype=np.int32) for r in self.rows],
            "c2v_ext": np.zeros((len(self.rows), self.zc), dtype=np.int32),
            "written": np.zeros(kernel, dtype=bool),
            "changed": False,
        }
        result = self._run(state, active_ext, early_term, max_iter, pre_iter, kernel_final, keep)
        if keep == "last":
            result.states = {result.iters: self._snapshot(state)}
        return result

    def _run(self, state, active_ext, early_term, max_iter, pre_iter, kernel_final, keep):
        states = {}
        full = tables.layer_order(self.bg, active_ext, self.order_source)
        core = [r for r in full if r < tables.CORE_ROWS]
        verdicts = []
        history = []
        iters = 0
        pre_run = 0
        bits = self.hard_bits(state["app"])
        if early_term and kernel_final and pre_iter:
            for _ in range(pre_iter):
                passed, bits, crc_ok = self._iteration(core, state)
                iters += 1
                verdicts.append(passed)
                history.append((bits, crc_ok))
                if keep == "all":
                    states[iters] = self._snapshot(state)
                if passed:
                    return DecodeResult(bits, crc_ok, iters, True, verdicts, history, pre_run, 0, states)
                pre_run += 1
        for _ in range(max_iter):
            passed, bits, crc_ok = self._iteration(full, state)
            iters += 1
            verdicts.append(passed)
            history.append((bits, crc_ok))
            if keep == "all":
                states[iters] = self._snapshot(state)
            if early_term and passed:
                return DecodeResult(bits, crc_ok, iters, True, verdicts, history, pre_run, iters - pre_run,
                                    states)
        return DecodeResult(bits, crc.check(bits, self.crc_kind), iters, verdicts[-1], verdicts, history,
                            pre_run, iters - pre_run, states)
