# Transport-block derivation and descriptor checks

from dataclasses import dataclass, field

from . import tables

E_LIMIT = 2**24 - 1
MAX_CB = 152


@dataclass
class TbParams:
    bg: int
    A: int
    B: int = 0
    L: int = 0
    tb_crc24: int = 0
    C: int = 0
    Bp: int = 0
    Kp: int = 0
    Kb: int = 0
    zc: int = 0
    ils: int = 0
    K: int = 0
    F: int = 0
    N: int = 0
    Ncb: int = 0
    k0: int = 0
    G: int = 0
    qm: int = 0
    nl: int = 0
    e_lo: int = 0
    e_hi: int = 0
    num_lo: int = 0
    errors: list = field(default_factory=list)

    @property
    def legal(self):
        return not self.errors

    def E(self, r):
        return self.e_lo if r < self.num_lo else self.e_hi

    @property
    def E_list(self):
        return [self.E(r) for r in range(self.C)]

    @property
    def filler_lo(self):
        """First filler position of the circular buffer."""
        return self.Kp - 2 * self.zc

    @property
    def filler_hi(self):
        """End of the filler range of the circular buffer."""
        return self.K - 2 * self.zc

    @property
    def fillers_below_ncb(self):
        return max(0, min(self.filler_hi, self.Ncb) - self.filler_lo)

    @property
    def kernel_cb_cols(self):
        return tables.KERNEL_COLS[self.bg] - 2

    @property
    def crc_kind(self):
        if self.C > 1:
            return "24B"
        return "24A" if self.tb_crc24 else "16"

    def kernel_final(self, r):
        return self.k0 == 0 and self.E(r) <= self.Ncb - self.fillers_below_ncb


def code_block_geometry(bg, A):
    """B, L, C, B', K', Kb, Zc, iLS, K, F, N of TS 38.212 5.2.2 and 5.3.2."""
    L = 24 if A > 3824 else 16
    B = A + L
    kcb = tables.KCB[bg]
    if B <= kcb:
        C, Bp = 1, B
    else:
        C = -(-B // (kcb - 24))
        Bp = B + 24 * C
    Kp = -(-Bp // C)
    if bg == 1:
        Kb = 22
    elif B > 640:
        Kb = 10
    elif B > 560:
        Kb = 9
    elif B > 192:
        Kb = 8
    else:
        Kb = 6
    fits = [z for z in tables.LIFT_SIZES if Kb * z >= Kp]
    zc = fits[0] if fits else 0
    K = tables.INFO_COLS[bg] * zc
    return dict(B=B, L=L, C=C, Bp=Bp, Kp=Kp, Kb=Kb, zc=zc,
                ils=tables.set_index(zc) if zc else 0, K=K, F=K - Kp,
                N=tables.N_COLS[bg] * zc)


def derive(desc, z_max=tables.ZC_LIMIT, compand_build=True):
    """Per-transport-block parameters and the list of descriptor errors."""
    bg = desc.bg
    p = TbParams(bg=bg, A=desc.tbs, G=desc.g, qm=desc.qm, nl=desc.nl)
    errors = p.errors

    # Field checks
    if desc.qm not in (1, 2, 4, 6, 8):
        errors.append("qm")
    if not 1 <= desc.nl <= 4:
        errors.append("nl")
    if desc.tbs == 0 or desc.tbs % 8:
        errors.append("tbs")
    if desc.max_iter == 0:
        errors.append("max_iter")
    if desc.pre_iter == 3:
        errors.append("pre_iter")
    if desc.out_addr % 64:
        errors.append("out_addr")
    if desc.harq_en and desc.harq_addr % 64:
        errors.append("harq_addr")
    if desc.compand and not compand_build:
        errors.append("compand")
    if desc.lbrm and desc.tbs_lbrm == 0:
        errors.append("tbs_lbrm")
    if desc.budget_en and not 1 <= desc.min_iter <= desc.max_iter:
        errors.append("min_iter")
    if desc.soft_en and desc.soft_addr % 64:
        errors.append("soft_addr")
    if desc.qm in (1, 2, 4, 6, 8) and 1 <= desc.nl <= 4:
        if desc.g == 0 or desc.g % (desc.qm * desc.nl):
            errors.append("g")
    else:
        if desc.g == 0:
            errors.append("g")
    if desc.tbs == 0:
        return p

    # Code-block geometry
    geo = code_block_geometry(bg, desc.tbs)
    for key, value in geo.items():
        setattr(p, key, value)
    p.tb_crc24 = int(desc.tbs > 3824)
    if p.Bp % p.C:
        errors.append("bprime")
    if p.C > MAX_CB:
        errors.append("num_cb")
    if bg == 2 and p.Kp > 3840:
        errors.append("kprime")
    if p.zc == 0:
        errors.append("no_lift")
        return p
    if p.zc > z_max:
        errors.append("zc")

    # Circular buffer
    p.Ncb = p.N
    if desc.lbrm and desc.tbs_lbrm:
        p.Ncb = min(p.N, (3 * desc.tbs_lbrm) // (2 * p.C))
    n = tables.K0_FACTOR[bg][desc.rv]
    p.k0 = (n * p.Ncb // p.N) * p.zc

    # Rate-matching output per block
    if "g" not in errors and "qm" not in errors and "nl" not in errors:
        step = desc.qm * desc.nl
        gp = desc.g // step
        p.num_lo = p.C - gp % p.C
        p.e_lo = step * (gp // p.C)
        p.e_hi = step * (-(-gp // p.C))
        if p.e_hi > E_LIMIT:
            errors.append("e")
        if gp < p.C:
            errors.append("g_below_c")
    return p
