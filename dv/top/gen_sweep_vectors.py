#!/usr/bin/env python3
# Status, bus error and abort phase sweeps: vector builders

"""gen_top_vectors.py adds SWEEP_BUILDERS to its own table.

Every expected entry comes from the reference model, or, for a job that is
not decoded, from the specification's rule that such a job reports 0 in
every field but status, code id, tag, descriptor index and ring.
"""

import numpy as np

import gen_top_vectors as top
from crn_model import encode_info, rate_match, txn
from crn_model.encoder import to_beats
from gen_tx_vectors import checker_line, combine_job, first_copy, tx_job

KIND_LINE = 0
KIND_MEM = 1
KIND_TX = 2
RESP_SLVERR = 2
RESP_DECERR = 3
ST_CRC_ERROR = 2
ST_BAD_DESCRIPTOR = 4
ST_CODE_INVALID = 5
ST_DMA_READ_ERROR = 7
ST_DMA_WRITE_ERROR = 8
FULL_256 = (1 << 256) - 1
MASK_PHASE = 1 << 31
MASK_BYTES = top.field_mask(192, 32)
ADDR_48 = (1 << 48) - 1
UNUSED_CODE = 9
LINE_RING = 0
MEM_RING = 1
TX_RING = 4
TX_TDEST = 3
ERROR_SPAN = 4096
READ_DELAY = 3000


# Job records already emitted

def job_lines(vec, job):
    """Line numbers of a job's header, descriptor, expected entry and output image."""
    start = vec.lines.index(next(line for line in vec.lines if line.startswith(f"job {job} ")))
    end = start + 3
    while not vec.lines[end].startswith("s "):
        end += 1
    return start, end


def job_desc(vec, job):
    start, _ = job_lines(vec, job)
    return int(vec.lines[start + 1].split()[1], 16)


def job_status(vec, job):
    start, _ = job_lines(vec, job)
    return int(vec.lines[start + 2].split()[1], 16) & 0xFF


def rewrite_job(vec, job, desc=None, expect=None, mask=None, use_gen=None, drop_output=False):
    """Change a job's descriptor or expectation; drop_output leaves no output image."""
    start, end = job_lines(vec, job)
    header = vec.lines[start].split()
    old_desc = int(vec.lines[start + 1].split()[1], 16)
    _, old_expect, old_mask = vec.lines[start + 2].split()
    if use_gen is not None:
        header[5] = str(int(use_gen))
        vec.lines[start] = " ".join(header)
    desc = old_desc if desc is None else desc
    expect = int(old_expect, 16) if expect is None else expect
    mask = int(old_mask, 16) if mask is None else mask
    vec.lines[start + 1] = f"d {desc:064x}"
    vec.lines[start + 2] = f"x {expect:064x} {mask:064x}"
    if drop_output:
        out_addr = desc >> 64 & ADDR_48
        vec.lines[start + 3:end] = [f"o {out_addr:012x} 0"]


def with_field(desc, lsb, value):
    """Descriptor with the 64-bit address field at lsb replaced."""
    return desc & ~(((1 << 64) - 1) << lsb) | value << lsb


def error_range(vec, resp, write):
    """A 4 KB aligned buffer answered with resp for reads or writes."""
    addr = (vec.alloc(ERROR_SPAN) + ERROR_SPAN - 1) // ERROR_SPAN * ERROR_SPAN
    vec.next_addr = max(vec.next_addr, addr + ERROR_SPAN)
    vec.lines.append(f"r {addr:012x} {addr + ERROR_SPAN - 1:012x} {resp} {int(write)}")
    return addr


def not_decoded(vec, ring, status, code_id, tag):
    """Entry of a job that was not decoded, checked in every field but the phase."""
    return vec.cpl(status, 0, code_id, False, False, False, tag, ring, 0, 0, 0, 0), \
        FULL_256 & ~MASK_PHASE


# Receive jobs that the model decodes

def bad_crc_codeword(vec, name):
    """Codeword of a CRC code whose CRC field does not match its payload."""
    _, code = vec.code(name)
    for _ in range(20):
        info = np.zeros(code.k, dtype=np.uint8)
        info[:code.payload_bits] = vec.rng.integers(0, 2, code.payload_bits)
        info[code.payload_bits:code.payload_bits + 32] = vec.rng.integers(0, 2, 32)
        sent = rate_match(code, encode_info(code, info))
        if not txn.crc_matches(code, info[:code.payload_bits + 32]):
            return sent
    raise AssertionError(f"{name}: no random CRC field differs from the payload CRC")


def mem_job_from(vec, name, ring, hard, erased, max_iter=20, group=0, allow_abort=False):
    """RX_MEM job on a given channel, as gen_top_vectors.mem_job builds it."""
    code_id, code = vec.code(name)
    chan_hard, chan_erase = txn.derate(code, to_beats(hard), to_beats(erased))
    image = txn.column_words(chan_hard, chan_erase)
    in_addr = vec.alloc(len(image))
    vec.preload(in_addr, image)
    received = txn.erased_transmitted(code, chan_erase)
    desc, expect, out_addr, output, save_addr, save_image, _ = vec.decode_expect(
        name, ring, chan_hard, chan_erase, received, max_iter, True, False, False)
    desc |= in_addr << 128
    return vec.emit_job(ring, KIND_MEM, group, desc, expect,
                        FULL_256 & ~top.MASK_CORE & ~MASK_PHASE, True, code_id, False,
                        allow_abort, out_addr, output, save_addr, save_image)


def write_error(vec, job, resp):
    """Point a decoded job's output at a write error range.

    The decode fields stay those of the model, because the job was decoded.
    The byte count is left out: the specification defines it as the padded
    length actually written and does not say what an answered error counts.
    """
    addr = error_range(vec, resp, True)
    start, _ = job_lines(vec, job)
    _, expect, mask = vec.lines[start + 2].split()
    expect = int(expect, 16) & ~0xFF | ST_DMA_WRITE_ERROR
    rewrite_job(vec, job, desc=with_field(job_desc(vec, job), 64, addr), expect=expect,
                mask=int(mask, 16) & ~MASK_BYTES, drop_output=True)


def first_copy_buffer(vec, name):
    """A preloaded first copy of a random codeword of a code."""
    _, code = vec.code(name)
    _, hard, erased = first_copy(vec, code, 0.02, 0.05)
    image = txn.column_words(*txn.derate(code, to_beats(hard), to_beats(erased)))
    addr = vec.alloc(len(image))
    vec.preload(addr, image)
    return addr


# Jobs completed without a decode

def refused_rx(vec, ring, status, code_id, name, ctrl_extra=0, max_iter=10, addr_out=None,
               addr_in=None, combine=False, kind=KIND_LINE, group=0):
    """RX job refused before its decode, with a line frame of the code's length.

    The frame is drained to TLAST (interface specification, Descriptor rings).
    """
    tag = int(vec.rng.integers(0, 1 << 32))
    out = vec.alloc(64) if addr_out is None else addr_out
    source = vec.alloc(64) if addr_in is None else addr_in
    desc = vec.descriptor(code_id, max_iter, True, False, False, tag, out, addr_in=source,
                          combine=combine) | ctrl_extra
    expect, mask = not_decoded(vec, ring, status, code_id, tag)
    job = vec.emit_job(ring, kind, group, desc, expect, mask, False, code_id, False, False,
                       out & ADDR_48, b"")
    if kind == KIND_LINE:
        _, code = vec.code(name)
        hard, erased = vec.channel(code, 0.0, 0.0)
        vec.admit(ring, KIND_LINE, True)
        vec.emit_frame(ring, group, job, to_beats(hard), to_beats(erased), False)
    return job


def refused_tx(vec, ring, status, code_id, name, ctrl_extra=0, addr_in=None, group=0):
    """TX job that sends nothing; its generation and every other field are 0."""
    _, code = vec.code(name)
    tag = int(vec.rng.integers(0, 1 << 32))
    if addr_in is None:
        addr_in = vec.alloc(-(-code.payload_bits // 256) * 32)
    desc = vec.descriptor(code_id, int(vec.rng.integers(0, 256)), False, False, False, tag, 0,
                          addr_in=addr_in) | TX_TDEST << 16 | ctrl_extra
    expect, mask = not_decoded(vec, ring, status, code_id, tag)
    return vec.emit_job(ring, KIND_TX, group, desc, expect, mask, False, code_id, False, False,
                        0, b"")


# Tests

def build_status_sweep(vec):
    """Every missing status per job type, each between jobs that complete OK."""
    checker_line(vec)
    small, crc = "z16_mb3", "z64_crc"
    small_id, _ = vec.code(small)
    crc_id, _ = vec.code(crc)

    # Line ring: refused plain and combined descriptors, write errors, addresses not used
    vec.line_job(small, LINE_RING, flip=0.01)
    refused_rx(vec, LINE_RING, ST_BAD_DESCRIPTOR, small_id, small, ctrl_extra=1 << 19)
    refused_rx(vec, LINE_RING, ST_BAD_DESCRIPTOR, small_id, small, max_iter=0)
    refused_rx(vec, LINE_RING, ST_BAD_DESCRIPTOR, small_id, small, addr_out=1 << 48)
    refused_rx(vec, LINE_RING, ST_CODE_INVALID, UNUSED_CODE, small)
    job = vec.line_job(crc, LINE_RING, flip=0.01)
    write_error(vec, job, RESP_SLVERR)

    # A plain line job does not use addr_in or addr_save, so their low bits do not matter
    job = vec.line_job(small, LINE_RING, flip=0.01)
    desc = with_field(with_field(job_desc(vec, job), 128, vec.alloc(64) + 5), 192,
                      vec.alloc(64) + 17)
    rewrite_job(vec, job, desc=desc)

    copy = first_copy_buffer(vec, crc)
    refused_rx(vec, LINE_RING, ST_BAD_DESCRIPTOR, crc_id, crc, addr_in=copy + 8, combine=True)
    refused_rx(vec, LINE_RING, ST_BAD_DESCRIPTOR, crc_id, crc, ctrl_extra=1 << 31, addr_in=copy,
               combine=True)
    refused_rx(vec, LINE_RING, ST_CODE_INVALID, UNUSED_CODE, crc, addr_in=copy, combine=True)

    # Combined frame that converges to a codeword with a wrong CRC
    _, code = vec.code(crc)
    sent = bad_crc_codeword(vec, crc)
    first_hard = sent ^ (vec.rng.random(code.e) < 0.02).astype(np.uint8)
    first_erase = (vec.rng.random(code.e) < 0.05).astype(np.uint8)
    image = txn.column_words(*txn.derate(code, to_beats(first_hard), to_beats(first_erase)))
    addr = vec.alloc(len(image))
    vec.preload(addr, image)
    retry_erase = (vec.rng.random(code.e) < 0.3).astype(np.uint8)
    job, result, _ = combine_job(vec, crc, LINE_RING, sent.copy(), retry_erase, addr, image)
    assert result.status == "CRC_ERROR", f"combined bad-CRC frame gives {result.status}"

    # Combined frame whose output write is answered DECERR
    _, hard, erased = first_copy(vec, code, 0.01, 0.02)
    image = txn.column_words(*txn.derate(code, to_beats(hard), to_beats(erased)))
    addr = vec.alloc(len(image))
    vec.preload(addr, image)
    retry_erase = (vec.rng.random(code.e) < 0.05).astype(np.uint8)
    job, result, _ = combine_job(vec, crc, LINE_RING, hard.copy(), retry_erase, addr, image)
    assert result.status == "OK", f"combined frame for the write error gives {result.status}"
    write_error(vec, job, RESP_DECERR)
    vec.line_job(small, LINE_RING, flip=0.01)

    # Memory ring: CRC error, frame read answered DECERR, addr_save not used
    vec.mem_job(small, MEM_RING, flip=0.01)
    job = mem_job_from(vec, crc, MEM_RING, bad_crc_codeword(vec, crc),
                       np.zeros(code.e, dtype=np.uint8))
    assert job_status(vec, job) == ST_CRC_ERROR, "memory bad-CRC frame is not CRC_ERROR"
    job = vec.mem_job(small, MEM_RING, flip=0.01)
    desc = with_field(job_desc(vec, job), 128, error_range(vec, RESP_DECERR, False))
    tag = desc >> 32 & 0xFFFFFFFF
    expect, mask = not_decoded(vec, MEM_RING, ST_DMA_READ_ERROR, small_id, tag)
    rewrite_job(vec, job, desc=desc, expect=expect, mask=mask, use_gen=False, drop_output=True)
    job = vec.mem_job(small, MEM_RING, flip=0.01)
    rewrite_job(vec, job, desc=with_field(job_desc(vec, job), 192, vec.alloc(64) + 3))

    # Transmit ring: refused descriptors, and addr_out and addr_save that TX does not use
    tx_job(vec, small, TX_RING, tdest=TX_TDEST)
    refused_tx(vec, TX_RING, ST_BAD_DESCRIPTOR, small_id, small, ctrl_extra=1 << 19)
    refused_tx(vec, TX_RING, ST_BAD_DESCRIPTOR, small_id, small, addr_in=vec.alloc(64) + 4)
    refused_tx(vec, TX_RING, ST_BAD_DESCRIPTOR, crc_id, crc, addr_in=1 << 48)
    refused_tx(vec, TX_RING, ST_CODE_INVALID, UNUSED_CODE, small)
    job, _, _ = tx_job(vec, crc, TX_RING, tdest=TX_TDEST)
    desc = with_field(with_field(job_desc(vec, job), 64, vec.alloc(64) + 9), 192,
                      vec.alloc(64) + 30)
    rewrite_job(vec, job, desc=desc)
    tx_job(vec, small, TX_RING, tdest=TX_TDEST)


def build_bus_error_sweep(vec):
    """Descriptor reads and a completion write answered with errors, by group.

    0: one job on each ring. 1: the memory job whose descriptor read gets
    SLVERR, beside line and TX jobs. 2: the line job whose descriptor read
    gets DECERR. 3: a frame for the stopped line ring, dropped. 4: the memory
    job whose completion write gets DECERR. 5: traffic after the restarts.
    The test places the error ranges, because they follow the ring slots.
    """
    checker_line(vec)
    small = "z16_mb3"
    for group in (0, 1):
        vec.mem_job(small, MEM_RING, flip=0.01, group=group)
        vec.line_job(small, LINE_RING, flip=0.01, group=group)
        tx_job(vec, small, TX_RING, tdest=TX_TDEST, group=group)
    vec.line_job(small, LINE_RING, flip=0.01, group=2)
    vec.admission.configure(LINE_RING, KIND_LINE, running=False)
    vec.drop_frame(small, LINE_RING, group=3)
    vec.admission.configure(LINE_RING, KIND_LINE)
    vec.mem_job(small, MEM_RING, flip=0.01, group=4)
    vec.mem_job(small, MEM_RING, flip=0.01, group=5)
    vec.line_job(small, LINE_RING, flip=0.01, group=5)
    tx_job(vec, small, TX_RING, tdest=TX_TDEST, group=5)


def build_abort_phases(vec):
    """Jobs for each abort phase, by group.

    0: one job on each ring, then every ring aborted idle. 1: a line
    descriptor whose frame is held back. 2: a memory job whose frame read is
    answered READ_DELAY cycles late. 3: whole-codeword line jobs on a long
    code, aborted in an unload. 4 and 5: long line and memory decodes,
    aborted in the re-decode of a faulted job. 6: traffic after the restarts.
    """
    checker_line(vec)
    small, crc, wide = "z16_mb3", "z64_crc", "z64_e512"
    for ring_job in (lambda: vec.line_job(small, LINE_RING, flip=0.01, group=0),
                     lambda: vec.mem_job(small, MEM_RING, flip=0.01, group=0),
                     lambda: tx_job(vec, small, TX_RING, tdest=TX_TDEST, group=0)):
        ring_job()
    vec.line_job(small, LINE_RING, flip=0.01, group=1)

    job = vec.mem_job(crc, MEM_RING, flip=0.01, group=2, allow_abort=True)
    _, code = vec.code(crc)
    in_addr = job_desc(vec, job) >> 128 & ADDR_48
    vec.lines.append(f"rdelay {in_addr:012x} {in_addr + code.nb * 64 - 1:012x} {READ_DELAY}")

    for _ in range(2):
        vec.line_job(wide, LINE_RING, flip=0.005, whole=True, group=3, allow_abort=True)
    for _ in range(2):
        vec.line_job(crc, LINE_RING, flip=0.01, max_iter=120, et=False, whole=True, group=4,
                     allow_abort=True)
    for _ in range(2):
        vec.mem_job(crc, MEM_RING, flip=0.01, max_iter=120, et=False, whole=True, group=5,
                    allow_abort=True)

    vec.line_job(small, LINE_RING, flip=0.01, group=6)
    vec.mem_job(small, MEM_RING, flip=0.01, group=6)
    tx_job(vec, small, TX_RING, tdest=TX_TDEST, group=6)


SWEEP_BUILDERS = {
    "status_sweep": build_status_sweep,
    "bus_error_sweep": build_bus_error_sweep,
    "abort_phases": build_abort_phases,
}
