# =============================================================================
# regs_model.py : register map and behaviour model from the interface spec
# =============================================================================
"""Register model of the control port, typed from the register map tables of
the interface specification. It holds the software-visible state and predicts
every read, PSLVERR answer and side effect of a transfer."""

# -----------------------------------------------------------------------------
# Event bits
# -----------------------------------------------------------------------------
EV_NAMES = ["SYM_IN", "SYM_OUT", "FFT_SAT", "NOISI", "PRE_MISS", "LOCK_ACQ",
            "LOCK_LOST", "FRAME_SKIP", "CFG_APPLY", "CFG_LATE", "CFG_ILLEGAL",
            "OB_DROP", "RP_DROP", "LOP", "OVF", "CLIP"]
EV = {name: bit for bit, name in enumerate(EV_NAMES)}
EV_W = 16

# -----------------------------------------------------------------------------
# Offsets
# -----------------------------------------------------------------------------
ID = 0x000
CTRL = 0x004
STATUS = 0x008
CFG_STATUS = 0x00C
SHD_CFG0 = 0x010
SHD_CFG1 = 0x014
COMMIT = 0x018
ACT_CFG0 = 0x020
ACT_CFG1 = 0x024
PEND_CFG0 = 0x028
PEND_CFG1 = 0x02C
NCO_INC = 0x030
IN_PWR = 0x040
IRQ_STATUS = 0x0C0
IRQ_ENABLE = 0x0C4
STAT_CTRL = 0x0D0
STAT_EVENT = 0x100
STAT_CLIP = 0x140
STAT_OVF = 0x160

# Parameter words: offset, width, reset (antenna enable is build dependent)
PARAMS = {
    "ANT_EN":         (0x080, None, None),
    "DC_SHIFT":       (0x084, 4, 14),
    "PWR_LEN":        (0x088, 4, 10),
    "LOP_LEVEL":      (0x08C, 16, 16),
    "CFO_SHIFT":      (0x090, 4, 4),
    "ACQ_THRESH":     (0x094, 16, 0x4000),
    "ACQ_PLATEAU":    (0x098, 12, 16),
    "SBC_THRESH":     (0x09C, 16, 0xF0A4),
    "SBC_AVG":        (0x0A0, 5, 4),
    "WIN_BACKOFF":    (0x0A4, 10, 8),
    "WIN_HYST":       (0x0A8, 8, 2),
    "CE_TF_SHIFT":    (0x0AC, 3, 1),
    "CE_NOISE_FLOOR": (0x0B0, 16, 16),
    "LLR_SCALE":      (0x0B4, 8, 0x10),
    "OUT_MODE":       (0x0B8, 1, 0),
    "LOL_COUNT":      (0x0BC, 4, 3),
    "SBC_MODE":       (0x0C8, 1, 1),
}

# Port of each parameter word on the register block
PARAM_PORTS = {
    "ANT_EN": "reg_ant_en", "DC_SHIFT": "reg_dc_shift",
    "PWR_LEN": "reg_pwr_len", "LOP_LEVEL": "reg_lop_level",
    "CFO_SHIFT": "reg_cfo_shift", "ACQ_THRESH": "reg_acq_thresh",
    "ACQ_PLATEAU": "reg_acq_plateau", "SBC_THRESH": "reg_sbc_thresh",
    "SBC_AVG": "reg_sbc_avg", "WIN_BACKOFF": "reg_win_backoff",
    "WIN_HYST": "reg_win_hyst", "CE_TF_SHIFT": "reg_ce_tf_shift",
    "CE_NOISE_FLOOR": "reg_ce_noise_floor", "LLR_SCALE": "reg_llr_scale",
    "OUT_MODE": "reg_out_mode", "LOL_COUNT": "reg_lol_count",
    "SBC_MODE": "reg_sbc_mode",
}

# -----------------------------------------------------------------------------
# Configuration set
# -----------------------------------------------------------------------------
# Defaults: N 1,024, L 256, B 16, D 12, 16-QAM, K 16 (codes)
CFG_DEFAULT = {"n": 2, "l": 32, "b": 1, "d": 1, "m": 1, "k": 16}


def cfg_words(cfg):
    word0 = cfg["n"] | (cfg["b"] << 8) | (cfg["d"] << 16) | (cfg["m"] << 24)
    word1 = cfg["l"] | (cfg["k"] << 16)
    return word0, word1


def cfg_from_words(word0, word1):
    return {"n": word0 & 0x7, "b": (word0 >> 8) & 0x3, "d": (word0 >> 16) & 0x3,
            "m": (word0 >> 24) & 0x7, "l": word1 & 0xFF, "k": (word1 >> 16) & 0xFF}


def cfg_bus(cfg):
    """Packing of the configuration bus (reg_act_cfg, reg_pend_cfg)."""
    return (cfg["n"] | (cfg["l"] << 3) | (cfg["b"] << 11) | (cfg["d"] << 13) |
            (cfg["m"] << 15) | (cfg["k"] << 18))


def cfg_check(cfg, log2_nmax):
    """Cause bits ERR_N, ERR_CODE, ERR_L, ERR_K of a commit (0 = legal)."""
    n_legal = cfg["n"] + 8 <= log2_nmax
    b_legal = cfg["b"] <= 2
    err_n = not n_legal
    err_code = not (b_legal and cfg["d"] <= 2 and cfg["m"] <= 4)
    err_l = False
    if n_legal and b_legal:
        length = 8 * cfg["l"]
        err_l = not ((8 << cfg["b"]) <= length <= (1 << (cfg["n"] + 8)) // 4)
    err_k = cfg["k"] == 0
    return int(err_n) | (int(err_code) << 1) | (int(err_l) << 2) | (int(err_k) << 3)


def strobe_mask(strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class RegsModel:
    """Software-visible state after a reset of the register block."""

    def __init__(self, num_ant, log2_nmax):
        self.num_ant = num_ant
        self.log2_nmax = log2_nmax
        self.reset()

    def reset(self):
        self.rx_enable = 0
        self.soft_reset = 0
        self.params = {}
        for name, (_, width, reset) in PARAMS.items():
            self.params[name] = (1 << self.num_ant) - 1 if name == "ANT_EN" else reset
        self.irq_enable = 0
        self.irq_status = 0
        self.shadow = dict(CFG_DEFAULT)
        self.active = dict(CFG_DEFAULT)
        self.pending = dict(CFG_DEFAULT)
        self.pend_valid = 0
        self.pend_now = 0
        self.pend_frame = 0
        self.act_tag = 0
        self.late = 0
        self.illegal = 0
        self.cause = 0
        self.power = [0] * self.num_ant
        self.events = [0] * EV_W
        self.clip = [0] * self.num_ant
        self.ovf = [0] * self.num_ant

    # -------------------------------------------------------------------------
    def param_width(self, name):
        return self.num_ant if name == "ANT_EN" else PARAMS[name][1]

    def id_word(self):
        return 0x10 | (self.num_ant << 8) | (self.log2_nmax << 12) | (0x565A << 16)

    def mapped(self, addr):
        """True when a transfer to addr is answered without PSLVERR."""
        if addr & 3:
            return False
        fixed = {ID, CTRL, STATUS, CFG_STATUS, SHD_CFG0, SHD_CFG1, COMMIT,
                 ACT_CFG0, ACT_CFG1, PEND_CFG0, PEND_CFG1, NCO_INC, IRQ_STATUS,
                 IRQ_ENABLE, STAT_CTRL}
        fixed |= {offset for offset, _, _ in PARAMS.values()}
        if addr in fixed:
            return True
        for base, count in ((IN_PWR, self.num_ant), (STAT_EVENT, EV_W),
                            (STAT_CLIP, self.num_ant), (STAT_OVF, self.num_ant)):
            if base <= addr < base + 4 * count:
                return True
        return False

    def write_error(self, addr, data, strb):
        if not self.mapped(addr):
            return True
        if addr == COMMIT and strb != 0xF:
            return True
        if addr == PARAMS["SBC_AVG"][0] and strb & 1:
            value = data & 0x1F
            return value < 1 or value > 16
        return False

    # -------------------------------------------------------------------------
    def read(self, addr, status=None):
        """Expected read data; status gives the live inputs of the block."""
        status = status or {}
        if addr == ID:
            return self.id_word()
        if addr == CTRL:
            return self.rx_enable | (self.soft_reset << 1)
        if addr == STATUS:
            return (status.get("search", 0) | (status.get("lock", 0) << 1) |
                    (status.get("demod", 0) << 2) | (status.get("srst_done", 0) << 3) |
                    (status.get("tag", 0) << 4) | (status.get("frame", 0) << 16))
        if addr == CFG_STATUS:
            return (self.pend_valid | (self.pend_now << 1) | (self.late << 2) |
                    (self.illegal << 3) | (self.cause << 4) | (self.act_tag << 8) |
                    (self.pend_frame << 16))
        if addr in (SHD_CFG0, SHD_CFG1):
            return cfg_words(self.shadow)[(addr - SHD_CFG0) // 4]
        if addr in (ACT_CFG0, ACT_CFG1):
            return cfg_words(self.active)[(addr - ACT_CFG0) // 4]
        if addr in (PEND_CFG0, PEND_CFG1):
            return cfg_words(self.pending)[(addr - PEND_CFG0) // 4]
        if addr in (COMMIT, STAT_CTRL):
            return 0
        if addr == NCO_INC:
            return status.get("nco", 0)
        if addr == IRQ_STATUS:
            return self.irq_status
        if addr == IRQ_ENABLE:
            return self.irq_enable
        for name, (offset, _, _) in PARAMS.items():
            if addr == offset:
                return self.params[name]
        if IN_PWR <= addr < IN_PWR + 4 * self.num_ant:
            return self.power[(addr - IN_PWR) // 4]
        if STAT_EVENT <= addr < STAT_EVENT + 4 * EV_W:
            return self.events[(addr - STAT_EVENT) // 4]
        if STAT_CLIP <= addr < STAT_CLIP + 4 * self.num_ant:
            return self.clip[(addr - STAT_CLIP) // 4]
        if STAT_OVF <= addr < STAT_OVF + 4 * self.num_ant:
            return self.ovf[(addr - STAT_OVF) // 4]
        return 0

    # -------------------------------------------------------------------------
    def write(self, addr, data, strb, events_same_cycle=0):
        """Applies a write; returns (pslverr, illegal_event)."""
        if self.write_error(addr, data, strb):
            return True, False
        mask = strobe_mask(strb)
        merge = lambda old, width: (old & ~mask | data & mask) & ((1 << width) - 1)
        illegal_event = False
        if addr == CTRL and strb & 1:
            self.rx_enable = data & 1
            self.soft_reset = (data >> 1) & 1
        elif addr in (SHD_CFG0, SHD_CFG1):
            words = list(cfg_words(self.shadow))
            index = (addr - SHD_CFG0) // 4
            words[index] = (words[index] & ~mask | data & mask)
            self.shadow = cfg_from_words(*words)
        elif addr == COMMIT:
            cause = cfg_check(self.shadow, self.log2_nmax)
            self.illegal = int(cause != 0)
            self.cause = cause
            if cause:
                illegal_event = True
            else:
                self.pending = dict(self.shadow)
                self.pend_valid = 1
                self.pend_frame = data & 0xFFFF
                self.pend_now = (data >> 16) & 1
        elif addr == IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable, 16)
        elif addr == IRQ_STATUS:
            self.irq_status &= ~(data & mask & 0xFFFF)
            self.irq_status |= events_same_cycle
        elif addr == STAT_CTRL:
            if strb & 1 and data & 1:
                self.events = [0] * EV_W
                self.clip = [0] * self.num_ant
                self.ovf = [0] * self.num_ant
        else:
            for name, (offset, _, _) in PARAMS.items():
                if addr == offset:
                    self.params[name] = merge(self.params[name], self.param_width(name))
        return False, illegal_event

    # -------------------------------------------------------------------------
    def apply(self, late):
        """seq_apply pulse: returns True when it moved a pending set."""
        if not self.pend_valid:
            return False
        self.active = dict(self.pending)
        self.act_tag = (self.act_tag + 1) % 16
        self.pend_valid = 0
        self.late = int(late)
        return True

    def count(self, bit, times=1):
        self.events[bit] = min(self.events[bit] + times, 0xFFFFFFFF)
