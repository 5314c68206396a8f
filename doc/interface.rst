Interface
=========

brd_top has one clock, one reset, an AXI4-Stream input for channel symbols, an AXI4-Stream output for decoded sectors and an APB4 register port. Everything is synchronous to ``clk``. This page gives what is seen at the ports. The decoding rules are in :doc:`algorithm`.

Configuration
-------------

The configuration is chosen at build time by the package ``brd_cfg_pkg`` and the code table ``brd_code_pkg`` in the file list. Only the default ships (``rtl/brd_cfg.f``). The test configurations are in ``dv/cfg/``.

==========  =========  ===========================================
name        default    range tested
==========  =========  ===========================================
Z           304        8 to 304, a multiple of P (4 in formal runs)
P           16         4, 8 or 16 dividing Z (2 in formal runs)
NB_COLS     30         30 (4 in formal runs)
N_M         6          4 to 10
W_M         6          5 to 7, with W_APP = W_M + 2
==========  =========  ===========================================

A sector has N = NB_COLS * Z symbols, N/2 input beats, K = (NB_COLS - 3) * Z information symbols and ceil(K/16) output data beats. At the default these are 9,120, 4,560, 8,208 and 513.

Ports
-----

==================  =====  =====  ==========================================================
port                dir    width  meaning
==================  =====  =====  ==========================================================
clk                 in     1      clock, 480 MHz
rst_n               in     1      asynchronous reset, active low
s_axis_tvalid       in     1      input beat valid
s_axis_tready       out    1      input beat accepted when both are high
s_axis_tdata        in     192    two channel symbols
s_axis_tlast        in     1      last beat of a sector
s_axis_tuser        in     16     sector tag, taken from the first beat of a sector
m_axis_tvalid       out    1      output beat valid
m_axis_tready       in     1      output beat accepted when both are high
m_axis_tdata        out    64     sixteen decoded symbols, or the status record
m_axis_tlast        out    1      status beat, the last beat of a sector
m_axis_tuser        out    1      status beat (high together with tlast)
apb_psel            in     1      APB4 select
apb_penable         in     1      APB4 enable
apb_pwrite          in     1      APB4 write
apb_paddr           in     12     byte address
apb_pwdata          in     32     write data
apb_pstrb           in     4      write byte strobes
apb_pprot           in     3      protection type, ignored
apb_prdata          out    32     read data
apb_pready          out    1      high except in reset, so there are no wait states
apb_pslverr         out    1      error response
==================  =====  =====  ==========================================================

Input stream
------------

Beat m of a sector carries symbols 2m and 2m + 1. Symbol 2m is in bits 93 to 0 and symbol 2m + 1 in bits 189 to 96. Bits 95, 94, 191 and 190 are ignored. Within a symbol, bits 3 to 0 hold the hard decision z and bits 4 + 6*(eta - 1) + 5 to 4 + 6*(eta - 1) hold the reliability R(eta) for eta = 1 to 15. Symbol n belongs to block column n / Z at position n mod Z.

A sector normally has exactly N/2 beats with tlast on the last one. The tag is taken from ``s_axis_tuser`` on the first beat. Two framing errors are handled without losing a beat:

* Early tlast. A tlast before beat N/2 ends the sector. The missing symbols are erasures (z = 0 and every reliability 0), the sector is then handled like a full one, and its status has the length-error flag set.
* Missing tlast. A sector closes after beat N/2 even without tlast, with the length-error flag set. The next beat starts the next sector and gives its tag.

``s_axis_tready`` is high except while no channel buffer is free, while an early-ended sector is being completed with erasures, and in reset. A buffer is free again from the second cycle after the status beat of its sector is accepted, and the completion of a sector of b beats takes the N/2 - b cycles after its tlast beat. Three channel buffers are used in turn, buffer 0 first after reset, so the block can hold one sector in output, one in decoding and one loading.

Output stream
-------------

Each sector gives ceil(K/16) data beats and then one status beat, in the order the sectors arrived. Data beat m carries information symbols 16m to 16m + 15, symbol 16m + k in bits 4k + 3 to 4k. Positions at or beyond K are zero. Data beats have tlast and tuser low. The status beat has tlast and tuser high and holds:

=======  ===============  =================================================================
bits     field            meaning
=======  ===============  =================================================================
15:0     tag              the sector's tag
20:16    iterations       iterations of the reported attempt, 0 when the sector was not decoded
21       converged        the syndrome of the output word is zero
22       retry            the reported attempt is the retry
23       length_error     early or missing tlast
35:24    unsatisfied      nonzero checks when the attempt stopped
51:36    changed          information symbols whose output differs from the channel hard decision
63:52    reserved         zero
=======  ===============  =================================================================

A failed sector is reported like any other, with converged low. Apart from at most one idle cycle before the status beat, the output of a sector waits only on ``m_axis_tready``. Once the last iteration's stop decision is taken, the last beat of the sector leaves within 700 cycles if the output is never held. The bound applies to decoded sectors. A sector that is not decoded leaves in turn after the sectors ahead of it.

Registers
---------

The registers are 32 bits wide at word addresses. PREADY is always high outside reset. An address is unmapped when it names no register or is unaligned (PADDR bits 1 and 0 not zero). Reads of an unmapped address return zero with PSLVERR. A write to an unmapped address, to a read-only register, or of an illegal value is refused with PSLVERR and changes nothing. Bytes whose PSTRB bit is low keep their value, and the merged word is checked for legality.

=======  ==================  ======  ==========  ===============================================
offset   name                access  reset       fields
=======  ==================  ======  ==========  ===============================================
0x000    ID                  RO      0x42524430  block identifier
0x004    CTRL                RW      0x0         bit 0 RETRY_EN, bit 1 CLEAR (write 1 to clear the three counters, reads 0), other bits must be 0
0x008    OFFSET              RW      0           bits W_M-1:0 offset added to the fill value, other bits must be 0
0x00C    LIMIT               RW      20          bits 4:0 iteration limit, 1 to 31, other bits must be 0
0x010    RETRY_OFFSET        RW      1           bits W_M-1:0 offset of the retry attempt, other bits must be 0
0x014    RETRY_LIMIT         RW      20          bits 4:0 iteration limit of the retry, 1 to 31, other bits must be 0
0x018    STATUS              RO      0x0         bit 0 decoding, bit 1 output active, bits 10:8 channel buffers in use, bit 8 + b for buffer b, other bits read 0
0x01C    SECTOR_COUNT        RO      0           status beats sent
0x020    FAILURE_COUNT       RO      0           status beats sent with converged low
0x024    LENGTH_ERROR_COUNT  RO      0           status beats sent with length_error high
=======  ==================  ======  ==========  ===============================================

The read data and PSLVERR are formed in the setup phase of an access and held in flops for the access phase, so a read of STATUS shows the block as it was in the setup phase, one cycle before the access phase. A counter read returns the count held in its access phase. A counter takes a status beat in the cycle after the beat is accepted on the output and wraps at 2^32. For a status beat accepted in cycle t (m_axis_tvalid, m_axis_tready and m_axis_tlast high), a read whose access phase is cycle t + 2 or later includes the beat, and one whose access phase is cycle t + 1 or earlier does not. A write of CLEAR whose access phase is cycle c empties the counters of every beat accepted up to cycle c - 2 and keeps a beat accepted in cycle c - 1, which a counter takes in cycle c together with the clear. Such a counter then holds 1, so no sector is lost from the count.

The decoder samples OFFSET, LIMIT, CTRL.RETRY_EN, RETRY_OFFSET and RETRY_LIMIT once for each sector, in the cycle the decoder takes the sector up, which is the cycle it decides either to start the first attempt or, for a sector that is not decoded, to report it. The sample takes the values held at the start of that cycle, so a write in the same cycle applies from the next sector on. A write never changes a sector already started.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage synchronizer, so the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. Reset aborts every sector in flight, discards partial loads and pending output, frees every channel buffer, and returns the registers and counters to their reset values. While the block is in reset ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low. From the first cycle after reset every port works: an input beat can be accepted and an APB access completes.
