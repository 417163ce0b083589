# =============================================================================
# params.py : line, code and frame constants
# =============================================================================

# line
SYMS = 160
LINE_BITS = 1280
LLR_MAX = 15

# inner code
HAM_N = 128
HAM_K = 119
HAM_WORDS = 10
INFO_BITS = HAM_WORDS * HAM_K

# outer code
GF_M = 10
GF_ORDER = 1023
GF_POLY = 0x409
BCH_N = 1020
BCH_K = 990
BCH_T = 3
BCH_GEN = 0x50A91113

ROW_BITS = 510
ROW_INFO = 480
ROW_PAR = 30
BLK_ROWS = 510

# row groups
GRP_TICKS = 3
GRP_ROWS = 7

# superframe
SF_BLOCKS = 7
SF_TICKS = 1530
SF_ROWS = SF_BLOCKS * BLK_ROWS
SF_GROUPS = SF_ROWS // GRP_ROWS
OH_ROWS = 4
OH_BITS = 128
FRAME_MARKER = 0x3B5F9C06A1E472D8
SCR_INIT_HI = 0x55
SCR_INIT_LO = 0xA5C

# client bytes
ROW_BYTES = ROW_INFO // 8
OH_ROW_BYTES = (ROW_INFO - 32) // 8
BEAT_BYTES = 160
PACKET_BITS = BLK_ROWS * ROW_INFO
PACKET_BITS_OH = PACKET_BITS - OH_BITS

# channels
MAX_CH = 4
SLOTS = 4
MAP_1X400 = 0
MAP_2X200 = 1
MAP_1X200_2X100 = 2
MAP_4X100 = 3
MAP_NAMES = {0: "1x400G", 1: "2x200G", 2: "1x200G+2x100G", 3: "4x100G"}
CALENDAR = {
    MAP_1X400: (0, 0, 0, 0),
    MAP_2X200: (0, 1, 0, 1),
    MAP_1X200_2X100: (0, 1, 0, 2),
    MAP_4X100: (0, 1, 2, 3),
}

# staircase decoder
WIN_SLOTS = 7
PASSES = 3
POOL_LANES = 48

# receive defaults (register reset values)
SCALE_RESET = 0x20
SYNC_THR_RESET = 4
SYNC_LOCK_RESET = 2
SYNC_UNLOCK_RESET = 3


def channels(chmap):
    """Channels present in a map, in increasing order."""
    return sorted(set(CALENDAR[chmap]))


def weight(chmap, ch):
    return CALENDAR[chmap].count(ch)


def first_slot(chmap, ch):
    return CALENDAR[chmap].index(ch)


def block_time_cycles(chmap, ch):
    """Line cycles per block time of a channel."""
    return SF_TICKS / SF_BLOCKS * SLOTS / weight(chmap, ch)
