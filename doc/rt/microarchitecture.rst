Remote terminal microarchitecture
=================================

This manual describes how the units of ``ep_rt`` are joined. What is seen at
the ports, registers and message RAM is specified in the remote terminal
interface specification. Types, widths and enums are defined once in
``ep_rt_pkg`` and ``ep_common_pkg``, and the register map in
``ep_rt_reg_pkg``.

Units
-----

=============== ===================== =====================================================
Unit            Files                 Job
=============== ===================== =====================================================
encoder         ``ep_mnch_enc``       common with the bus controller, one a bus
decoder         ``ep_mnch_dec``       common with the bus controller, one a bus
command unit    ``ep_rt_cmd``         commands for this RT, supersede strobe, legality
message engine  ``ep_rt_msg``         one message at a time, replies, mode codes, status
buffer manager  ``ep_rt_buf``         descriptors, buffer addresses, commit, lock, swap
host unit       ``ep_rt_host``        AXI4-Lite slave, registers, counters, interrupt,
                                      RAM arbiter, log writer, post-reset pass, SRAM
=============== ===================== =====================================================

The top level ``ep_rt`` holds the reset synchronizer, the strap
synchronizers, the two encoders and decoders and the four units. There is
one clock and one internal reset ``rst_n``. The transmitter output flops are
reset by ``rst_ni`` directly, as in the bus controller.

Contracts between units
-----------------------

Decoder words
~~~~~~~~~~~~~

Both decoders' ``word_valid``/``word_o`` go to the command unit and to the
message engine. The message engine also takes ``sync_valid``, ``sync_tag``,
``hold`` and ``receiving`` of both decoders, and drives each decoder's
``blank`` from its encoder's ``active``.

Command unit to message engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``supersede_o`` (one bit per bus) pulses in the cycle a decoder delivers a
  command for this RT, combinationally from the decoder word, the latched
  address, ``BCAST_ENABLE`` and ``ENABLE``. The message engine aborts the
  other bus's encoder from it with no further register stage, so the pins
  are idle two clocks later.
* ``cmd_valid_o``/``cmd_o`` (``rt_cmd_t``) give the validated command a few
  cycles later, after the table read, with its legality. ``cmd_valid_o`` is
  a one-cycle pulse and always follows a ``supersede_o`` of the same bus.
* ``second_valid_o``/``second_o`` (``rt_second_t``) give a valid transmit
  command for another RT that follows a receive command for this RT
  contiguously on the same bus.
* ``sender_of_broadcast`` in ``rt_cmd_t`` marks a transmit command for this
  RT that follows a broadcast receive contiguously on the same bus.

Message engine to buffer manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``start_valid``/``start`` (``rt_buf_start_t``) for every legal subaddress
  command that stores or sends data, at validation. The buffer manager reads
  the descriptor, applies a transmit swap, and answers ``start_done`` with
  the data address of word 0 (``start_addr``).
* ``rx_valid``/``rx_data``: one good receive data word, in order. The
  buffer manager writes it to the RAM within 64 clocks.
* ``tx_valid``/``tx_data``/``tx_ready``: transmit data words, read ahead,
  the first available before the reply starts.
* ``end_valid`` with ``end_commit``: the message ends, committing or not.
  ``end_done`` follows when the state and its mirror are written.

Buffer manager and host unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``lock_valid``/``lock_value``/``lock_done``: a ``LOCK`` write. The host
  unit holds its write response until ``lock_done``.

Message engine and host unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``rt_cfg_t`` from the host unit's registers, ``rt_state_t`` to them.
* ``end_valid``/``end`` (``rt_end_t``)/``end_ready`` into the log writer
  and counters. The log writer holds at least two ends.
* ``failsafe``, ``reset_rt`` pulses for the interrupt causes.

Message RAM ports
~~~~~~~~~~~~~~~~~

Every block requester has one ``ram_req_t``/``ram_rsp_t`` pair into the
arbiter in ``ep_rt_host``: the command unit (table reads), the buffer
manager (descriptor, data and state rows) and the host unit's log writer and
post-reset pass. The arbiter serves one access a cycle and alternates the
block class with the host when both wait.

Host unit
---------

``ep_rt_host`` joins the AXI4-Lite slave, the registers, the RAM window, the
arbiter with the SRAM wrapper, the post-reset pass and the log writer. The
slave and the arbiter are the bus controller's, shared from
``rtl/common/host``.

====================== ===========================================================
Module                 Contents
====================== ===========================================================
``ep_host_axi``        AXI4-Lite slave, one operation at a time, a write ahead of a
                       read, SLVERR outside the register and RAM windows
``ep_host_arb``        RAM arbiter and ``ep_sram_2048x64``, two-cycle reads
``ep_host_first``      lowest-index request picker used by the arbiter
``ep_rt_host_regs``    register file, strap latch, ``ENABLE`` refusal, range checks,
                       ``LOCK`` handshake, counters, interrupt causes and ``irq_o``
``ep_rt_host_ramport`` host RAM window, one row access an operation, state-row
                       writes refused
``ep_rt_host_init``    post-reset pass
``ep_rt_host_log``     end queue, counter pulses, log ring indices and row writes
====================== ===========================================================

An operation from the slave goes to the registers or to the RAM window.
Register reads and writes finish in the cycle they are presented, except a
``LOCK`` write, which drives ``lock_valid`` with ``lock_value`` and finishes
in the cycle ``lock_done`` returns. The host copy of ``LOCK`` is written in
that cycle. A refused write changes nothing and is answered with SLVERR at
once.

The arbiter serves the block requesters lowest index first: the post-reset
pass, the command unit, the buffer manager and the log writer. The host
window takes turns with that class when both wait, so a host access waits at
most two cycles for its grant. A grant is combinational from the request,
and every block requester holds its request and payload until granted.

The post-reset pass starts with the internal reset and writes state row
``2 * index + 1`` to 0 for the 64 descriptors, one row a grant. ``ENABLE`` is
refused while it runs, so no command reaches the RAM before it ends. With
the host taking every other cycle, the pass ends within 128 clocks.

The log writer takes every end that the message engine offers while its
queue of four has room. The outcome steps one of the four counters in the
cycle of the hand-over. An end with ``log`` set is queued with its two rows
already packed. The writer checks the ring, writes row 0, then row 1, and
advances the write index with the grant of row 1. A ring that is full when
the head is checked drops the entry, steps ``LOG_OVERFLOW`` and raises the
``OVERFLOW`` cause. The ``LOG`` cause is raised with the grant of row 1 when
the end carried ``irq``. A ``LOG_BASE`` or ``LOG_SIZE`` write restarts the
ring, and a row that was waiting for its grant is written to the new ring.

``irq_o`` is a flop loaded with the OR of ``IRQ_STATUS`` masked by
``IRQ_MASK``, so it follows a new cause two cycles after the event.

Top level
---------

``ep_rt`` holds the reset synchronizer, six strap synchronizers
(``rt_addr_i`` and ``rt_addr_par_i``, parity in bit 5 of ``straps``), an
encoder and a decoder for each bus, and the four units. Every unit and the
synchronizers run on the internal reset. The encoders' output flops take
``rst_ni`` directly, so the transmitters are inhibited while the reset
synchronizer fills.

The encoders start a word as soon as the engine offers it. Their target is
``asap``, the frame input is 0, the gap is ``RtGapClks`` and the fail-safe
time is ``RtFailsafeClks``. The engine places each reply by the time it
offers the first word and holds the start through ``hold``, stops a
transmission through ``stop`` and withdraws a pending word through
``abort``.

The top level checks the following invariants in simulation.

=========================== ==============================================================
Assertion                   Rule
=========================== ==============================================================
``OneTransmitter_A``        the two transmitters are never enabled in the same cycle
``NotShutDown_A``           a bus never transmits while it is shut down
``LineQuietAtStart_A``      a transmission never starts while its decoder was receiving a
                            word in the cycle before
``NotWhileDisabled_A``      both transmitters are inhibited two cycles after ``ENABLE``
                            reads 0
``EndNeedsCommand_A``       every end taken by the host unit belongs to an open command
``OpenBounded_A``           at most two commands are open, the ending one and its successor
``EndsInTime_A``            a command is open for less than 2^17 clocks
``OverlapShort_A``          two commands are open together for less than 256 clocks
=========================== ==============================================================

A command is open from its ``cmd_valid`` until an end is taken. A command
with ``sender_of_broadcast`` set takes the place of the broadcast receive
that it drops, which ends with no end of its own.
