=====================================
Dunbar-TQ Interface Specification
=====================================

.. sectnum::

Overview
========

Dunbar-TQ quantizes VVC transform blocks. Mode decision issues one descriptor
per transform block, the forward transform sends the block's coefficients,
and the block returns three results in issue order: quantized levels for the
residual coder, reconstructed coefficients for the inverse transform, and one
metric record with the block's distortion D, rate R and cost J. Firmware
programs the block through APB4 registers and loads table images (rate
tables, scaling lists, chroma QP tables and the lambda table) that the block
fetches through its own AXI4 read master.

Every stream is valid/ready and follows the AXI4-Stream handshake rules. A
transfer takes place in a cycle where TVALID and TREADY are both high. A
source never waits for TREADY before raising TVALID, and it holds TVALID and
the payload stable until the transfer.

Ports
=====

The top-level ports of ``dtq_top`` are listed in the table below. Widths are
in bits. The packed types are defined in ``dtq_pkg``.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``desc_valid_i``, ``desc_ready_o``
     - in, out
     - 1, 1
     - Descriptor handshake
   * - ``desc_i``
     - in
     - 41
     - Descriptor, ``dtq_desc_t`` (section Job port)
   * - ``cancel_valid_i``, ``cancel_ready_o``
     - in, out
     - 1, 1
     - Cancel handshake
   * - ``cancel_tag_i``
     - in
     - 8
     - Tag of the job to abandon
   * - ``coef_tvalid_i``, ``coef_tready_o``
     - in, out
     - 1, 1
     - Coefficient stream handshake
   * - ``coef_tdata_i``
     - in
     - 256
     - One 4x4 coefficient group, signed 16-bit coefficients
   * - ``coef_tid_i``
     - in
     - 8
     - Tag of the job the block belongs to
   * - ``coef_tlast_i``
     - in
     - 1
     - Last beat of a block
   * - ``coef_tuser_i``
     - in
     - 1
     - First beat of a block
   * - ``lvl_tvalid_o``, ``lvl_tready_i``, ``lvl_tdata_o``, ``lvl_tid_o``, ``lvl_tlast_o``
     - out, in, out, out, out
     - 1, 1, 256, 8, 1
     - Level stream to the residual coder
   * - ``rec_tvalid_o``, ``rec_tready_i``, ``rec_tdata_o``, ``rec_tid_o``, ``rec_tlast_o``
     - out, in, out, out, out
     - 1, 1, 256, 8, 1
     - Reconstruction stream to the inverse transform
   * - ``met_tvalid_o``, ``met_tready_i``, ``met_tdata_o``, ``met_tid_o``, ``met_tlast_o``
     - out, in, out, out, out
     - 1, 1, 256, 8, 1
     - Metric stream to mode decision
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1, 1, 1
     - APB4 control
   * - ``paddr_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 12, 32, 4, 3
     - APB4 address, write data, strobes and protection
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``m_axi_ar*``
     - out, in
     - see text
     - AXI4 read address channel (ARVALID, ARREADY, ARADDR 40, ARLEN 8, ARSIZE 3, ARBURST 2, ARID 4, ARCACHE 4, ARPROT 3)
   * - ``m_axi_r*``
     - in, out
     - see text
     - AXI4 read data channel (RVALID, RREADY, RDATA 128, RRESP 2, RLAST, RID 4)
   * - ``irq_o``
     - out
     - 1
     - Level interrupt

Clock and Reset
===============

The block has one clock domain. ``rst_ni`` resets it asynchronously and is
released through a two-stage synchronizer, so the logic leaves reset on the
second rising edge of ``clk_i`` after ``rst_ni`` rises. A reset clears every
job, coefficient page, survivor page, result ring, table bank and counter.
Both table banks are invalid afterwards.

While ``rst_ni`` is low and in the first cycle after the internal reset is
released, every ready output (``desc_ready_o``, ``cancel_ready_o``,
``coef_tready_o``, ``pready_o``, ``m_axi_rready_o``) and every valid output
(``lvl_tvalid_o``, ``rec_tvalid_o``, ``met_tvalid_o``, ``m_axi_arvalid_o``)
are low, so no port accepts or offers a transfer while the logic behind it is
in reset. ``irq_o`` is low.

The AXI read port is reset with ``rst_ni``. The interconnect port must be
reset with the block, or the block must not be reset while STATUS.LOAD_BUSY
is set, so that no read data of a burst issued before a reset arrives after
it.

A source that was part-way through a block when the reset arrived may go on
sending the rest of it. The coefficient writer discards every beat until one
with TUSER high, so the tail of an old block is never taken as a new block
(section Coefficient port). A Cb beat that the writer held for a joint block
is lost with the reset. Mode decision must not rely on descriptors or
cancels accepted before the reset: they are gone, and each tag may be used
again.

.. include:: if_jobs.rst

.. include:: if_coef.rst

.. include:: if_output.rst

.. include:: if_registers.rst
