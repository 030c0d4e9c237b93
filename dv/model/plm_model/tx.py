# Transmit cycle model

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import frame
from .frame import FrameFields

COMMIT_LEAD = 16
SLOT_LEAD = 12
FIFO_DEPTH = 512
BLOCK_EDGES = frame.WORDS

REG_ID = 0x000
REG_CTRL = 0x004
REG_IRQ_STATUS = 0x008
REG_IRQ_ENABLE = 0x00C
REG_TX_CODE_NEXT = 0x010
REG_TX_SWITCH_AT = 0x014
REG_TX_STATUS = 0x018
REG_TX_INJECT = 0x01C
ID_VALUE = 0x504C4D46

IRQ_TX_REFUSED = 0
IRQ_TX_SWITCHED = 1
TX_IRQ_MASK = (1 << IRQ_TX_REFUSED) | (1 << IRQ_TX_SWITCHED)

REGISTER_NAMES = {
    REG_ID: "ID",
    REG_CTRL: "CTRL",
    REG_IRQ_STATUS: "IRQ_STATUS",
    REG_IRQ_ENABLE: "IRQ_ENABLE",
    REG_TX_CODE_NEXT: "TX_CODE_NEXT",
    REG_TX_SWITCH_AT: "TX_SWITCH_AT",
    REG_TX_STATUS: "TX_STATUS",
    REG_TX_INJECT: "TX_INJECT",
}

LINE_FORBIDDEN = 0
LINE_REQUIRED = 1
LINE_OPTIONAL = 2


@dataclass
class TxFrame:
    epoch: int
    index: int
    commit_edge: int
    fields: FrameFields
    slots: list
    previous: "TxFrame" = None
    data_words: int = 0
    ended: bool = False
    flip: tuple = None
    line_words: list = field(default=None, repr=False)

    def word_edge(self, word):
        return self.commit_edge + COMMIT_LEAD + word


class TxModel:
    """Register and transmit state, stepped once per rising edge."""

    def __init__(self):
        self.frames = []
        self.epoch = -1
        self.errors = []
        self.hw_in_reset = True
        self._clear_registers()
        self._clear_transmitter()

    def _clear_registers(self):
        self.ctrl_tx_reset = 0
        self.code_next = 0
        self.switch_at = 0
        self.inject_row = 0
        self.inject_col = 0
        self.inject_arm = False
        self.irq_status = 0

    def _clear_transmitter(self):
        self.tx_in_reset = True
        self.epoch_start = None
        self.next_commit = None
        self.frame_index = 0
        self.frame_count = 0
        self.code = frame.CODE_T3
        self.pending = False
        self.switch_committed = False
        self.switch_target = 0
        self.switch_code = frame.CODE_T3
        self.fifo = deque()
        self.decisions = deque()
        self.current = None
        self.inject_arm = False

    # Register views as a read completing at the next edge sees them

    def tx_status(self):
        refused = self.irq_status >> IRQ_TX_REFUSED & 1
        if self.tx_in_reset:
            return refused << 1
        next_code = self.switch_code if self.pending else self.code
        to_go = (self.switch_target - self.frame_count) & 0xFFFF if self.pending else 0
        return (
            int(self.pending)
            | refused << 1
            | self.code << 2
            | next_code << 3
            | to_go << 4
            | self.frame_count << 16
        )

    def read_value(self, address):
        """Expected read data and the mask of bits that are checked, or None."""
        if address == REG_ID:
            return ID_VALUE, 0xFFFFFFFF
        if address == REG_IRQ_STATUS:
            return self.irq_status, TX_IRQ_MASK
        if address == REG_TX_CODE_NEXT:
            return self.code_next, 0xFFFFFFFF
        if address == REG_TX_SWITCH_AT:
            return self.switch_at, 0xFFFFFFFF
        if address == REG_TX_STATUS:
            return self.tx_status(), 0xFFFFFFFF
        if address == REG_TX_INJECT:
            return self.inject_row | self.inject_col << 9 | int(self.inject_arm) << 31, 0xFFFFFFFF
        return None

    def tready(self):
        return not self.hw_in_reset and not self.tx_in_reset and len(self.fifo) < FIFO_DEPTH

    def line_at(self, edge):
        """Whether a line word is due at this edge, and which one."""
        frame_now = self.current
        if frame_now is None or self.hw_in_reset:
            return LINE_FORBIDDEN, None, None
        offset = edge - self.epoch_start - COMMIT_LEAD
        if offset < 0:
            return LINE_FORBIDDEN, None, None
        kind = LINE_OPTIONAL if self.ctrl_tx_reset else LINE_REQUIRED
        return kind, self.epoch_frames[offset // BLOCK_EDGES], offset % BLOCK_EDGES

    # State changes of one edge, in the order the specification fixes

    def step(self, edge, rst_high, accepts=(), writes=()):
        self.set_now = 0
        if not rst_high:
            self.hw_in_reset = True
            self._clear_registers()
            self._clear_transmitter()
            for _ in accepts:
                self.errors.append((edge, "client word accepted during hardware reset"))
            for _ in writes:
                self.errors.append((edge, "APB write completed during hardware reset"))
            return

        leaving_hw = self.hw_in_reset
        self.hw_in_reset = False
        occupancy = len(self.fifo)
        first_soft_edge = bool(self.ctrl_tx_reset) and not self.tx_in_reset

        # Reset entry, reset exit or commit
        if self.ctrl_tx_reset:
            if not self.tx_in_reset:
                self._clear_transmitter()
            self.tx_in_reset = True
        elif self.tx_in_reset or leaving_hw:
            self._start_epoch(edge)
        elif edge == self.next_commit:
            self._commit(edge)

        # Slot decisions
        while self.decisions and self.decisions[0][0] == edge:
            _, tx_frame, slot = self.decisions.popleft()
            self._decide(tx_frame, slot)

        # Client words
        for word in accepts:
            if first_soft_edge:
                continue
            if self.tx_in_reset:
                self.errors.append((edge, "client word accepted while the transmitter is in reset"))
            elif edge == self.epoch_start:
                self.errors.append((edge, "client word accepted at the edge the reset ends"))
            elif occupancy >= FIFO_DEPTH:
                self.errors.append((edge, "client word accepted while the intake FIFO holds 512 words"))
            else:
                self.fifo.append(word)

        # Register writes, ordered after the commit
        for address, data, slverr in writes:
            if leaving_hw:
                self.errors.append((edge, "APB write completed at the edge rst_ni rises"))
                continue
            if not slverr:
                self._write(address, data)

    def _start_epoch(self, edge):
        self._clear_transmitter()
        self.tx_in_reset = False
        self.epoch += 1
        self.epoch_start = edge
        self.epoch_frames = []
        self.code = self.code_next
        self._commit(edge)

    def _commit(self, edge):
        self.frame_count = self.frame_index & 0xFFFF
        if self.frame_index > 0:
            if self.switch_committed and self.frame_count == self.switch_target:
                self.code = self.switch_code
                self.pending = False
                self.switch_committed = False
                self._set_irq(IRQ_TX_SWITCHED)
            elif self.pending:
                self.switch_committed = True

        if self.switch_committed:
            next_code = self.switch_code
            countdown = (self.switch_target - self.frame_count) & 0xFFFF
        else:
            next_code = self.code
            countdown = 0
        fields = FrameFields(frame_count=self.frame_count, code=self.code, next_code=next_code, countdown=countdown)
        tx_frame = TxFrame(
            epoch=self.epoch,
            index=self.frame_index,
            commit_edge=edge,
            fields=fields,
            slots=[None] * frame.SLOTS[self.code],
            previous=self.current,
        )
        if self.inject_arm:
            tx_frame.flip = (self.inject_row, self.inject_col)
            self.inject_arm = False
        self.frames.append(tx_frame)
        self.epoch_frames.append(tx_frame)
        self.current = tx_frame

        # Schedule the slot decisions of the new frame
        word_edge = edge + COMMIT_LEAD - SLOT_LEAD
        for slot, first_word in enumerate(frame.SLOT_FIRST_WORD[self.code]):
            self.decisions.append((word_edge + int(first_word), tx_frame, slot))

        self.frame_index += 1
        self.next_commit = edge + BLOCK_EDGES

    def _decide(self, tx_frame, slot):
        if not tx_frame.ended and self.fifo:
            tx_frame.slots[slot] = self.fifo.popleft()
            tx_frame.data_words += 1
        else:
            tx_frame.ended = True

    def _set_irq(self, bit):
        self.irq_status |= 1 << bit
        self.set_now |= 1 << bit

    def _refuse(self):
        self._set_irq(IRQ_TX_REFUSED)

    def _write(self, address, data):
        if address == REG_CTRL:
            self.ctrl_tx_reset = data & 1
        elif address == REG_IRQ_STATUS:
            self.irq_status &= ~(data & ~self.set_now)
        elif address == REG_TX_CODE_NEXT:
            if self.pending:
                self._refuse()
            else:
                self.code_next = data & 1
        elif address == REG_TX_SWITCH_AT:
            target = data & 0xFFFF
            distance = (target - self.frame_count - 1) & 0xFFFF
            if self.tx_in_reset or self.pending:
                self._refuse()
            elif not frame.SWITCH_MIN <= distance <= frame.SWITCH_MAX:
                self._refuse()
            else:
                self.pending = True
                self.switch_code = self.code_next
                self.switch_target = target
                self.switch_at = target
        elif address == REG_TX_INJECT:
            row = data & 0x1FF
            col = data >> 9 & 0x1FF
            if row >= frame.N or col >= frame.N:
                self._refuse()
            else:
                self.inject_row = row
                self.inject_col = col
                self.inject_arm = bool(data >> 31) and not self.tx_in_reset


def build_line_words(frames):
    """Fill in the line words of every frame, one staircase chain per epoch."""
    previous_block = {}
    for tx_frame in frames:
        if tx_frame.line_words is not None:
            continue
        earlier = tx_frame.previous
        tx_frame.fields.prev_words = earlier.data_words if earlier is not None else 0
        if earlier is None:
            prior = np.zeros((frame.N, frame.N), dtype=np.uint8)
        else:
            prior = previous_block[id(earlier)]
        info = frame.info_bits(tx_frame.fields, tx_frame.slots)
        block = frame.encode_rows(info, tx_frame.fields.code, prior)
        previous_block[id(tx_frame)] = block
        sent = block
        if tx_frame.flip is not None:
            sent = block.copy()
            sent[tx_frame.flip] ^= 1
        tx_frame.line_words = frame.block_words(sent)
