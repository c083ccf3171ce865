=============
Design review
=============

The plan was reviewed before design work by working concrete cases through
it, and reviewed again later from the requirements and the plan alone. The
plan for TLV parsing, parity capture, the digest and the statistics was
reviewed the same way, and its cases follow as rows 17 to 23. Rows 24
to 26 come from the review of the checksum validation plan, rows 27 and
28 from the review of the steering hash plan, rows 29 to 31 from the
review of the second pass plan, and rows 32 and 33 from the same review's
cases for the per-layer validators. Row 34 comes from a review of the
validators as built, row 35 from the review of the 800GbE build, and rows
36 and 37 from a review of the 800GbE build as built. The
table keeps every case that held for the plan, its fix, and the test or run
that covers it. A test named here is a top-level test of ``make test``
unless another target is given. A run that covers only part of a case
says which part.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A packet longer than 128 bytes starts in segment 1 and its next beat
       arrives two cycles later, as is normal at 400 Gb/s on the 786 Gb/s
       bus. The window closed with 128 bytes, so a TCP header at bytes 104
       to 136 was marked truncated and the result depended on arrival
       timing.
     - high
     - The FIFO read side keeps such a start beat until the next beat of the
       packet is present and then reads both in consecutive unstalled
       cycles. A bounded wait falls back to the head gap flag.
     - ``hold``
   * - 2
     - A commit landed between a packet's root lookup and its epoch stamp,
       so the root came from one epoch and the rest of the walk from the
       other.
     - high
     - The epoch is stamped at window close and the root is looked up one
       cycle later with the stamped epoch.
     - ``commit_offsets``, ``commit``
   * - 3
     - On an idle link the old epoch's in-flight count was already zero one
       cycle after a commit, so the drain ended at once and a write two
       cycles later changed an entry still used by a packet admitted in the
       old epoch.
     - high
     - The drain ends only once the flip has reached admission (c+4) and the
       old epoch's count is zero. Table writes and commits get ``SLVERR``
       until then.
     - ``drain``, and the ``make formal`` proof ``epoch/epoch``, bounded at
       16 cycles at the small configuration
   * - 4
     - A header ends at byte 256 of a long packet and TCP follows. The view
       at cursor 256 is zero, so the length function gave 0 and the node
       failed with the length code instead of truncation.
     - high
     - The cursor plus the minimum length is checked before any length field
       is read, then the length function, then its minimum, then the full
       bound.
     - ``bounds``, parse stage unit test, and the ``make formal`` proofs
       ``bounds/minimum`` (bounded at 6 cycles) and ``bounds/header`` (one
       lemma per stage cycle at depth 1, composed by argument), both at
       the small configuration
   * - 5
     - A TCP option with length 0 leaves the pointer in place, so pointer
       doubling stops where a serial walk never ends. Lengths of 1, and a
       length byte past the region end, were accepted.
     - high
     - Each TLV profile has a minimum TLV length. A shorter TLV, one whose
       header does not fit, or one that passes the region end is a TLV
       length error, so pointers always move forward.
     - ``unit_tlv`` (every error at every position), ``tlv_errors``
       (length bytes 0 and 1, a header cut by the region end), and the
       ``make formal`` lemmas of ``tlv/tlv`` with 16-byte regions, composed
       by argument
   * - 6
     - After reset the payload delay line's SRAM words are unwritten or
       stale, and their framing bits left as beats for a delay line's
       length.
     - high
     - The per-segment framing travels in reset flip-flops beside the SRAM
       data.
     - ``reset``. The netlist simulation from X (``make gate-test``) runs
       on the routed ``rpe_xmatch`` only, not on ``rpe_egress``.
   * - 7
     - The skid FIFO must write and read every cycle at independent
       addresses and must set an end on an entry already written, which
       one-port macros without a write mask cannot do.
     - medium
     - 1R1W macros for the data and flip-flops for the per-segment framing.
     - ``overflow``, ingress unit test
   * - 8
     - Stage cycle 2 chained a 64:1 field load, mask, trailing-zero count,
       shift, swap and a 4-bit multiply with a full carry-propagate add,
       about one whole cycle.
     - medium
     - The shift count moves to cycle 1, the product stays in carry-save
       form, and the added length joins the cursor add in cycle 3. The
       length may saturate above the window size.
     - ``make synth``: ``rpe_parse_stage`` meets 2,604 ps with +210.9 ps
   * - 9
     - The reduced layout build kept every full width and stayed near half a
       million cells, and the action estimate was low by 30 to 100 bits.
     - high
     - Width parameters for the sizes that drive area, synthesis unit by unit
       at full size, and one layout configuration under 40,000 cells.
     - ``make synth`` (cell counts per unit at full size),
       ``make test-small``, and ``make pnr``, which has routed
       ``rpe_xmatch`` at the small configuration
   * - 10
     - GRE with checksum, key and sequence puts the key at bytes 8 to 11. A
       fixed-offset rule read the checksum word, and copied other bytes into
       the key field when K was absent.
     - medium
     - A rule can name a flag field by index, reads it at its computed
       offset, and writes nothing when the flag is absent.
     - ``gre_flags``, parse stage unit test
   * - 11
     - A receiver that waits for ``tvalid`` before raising ``tready`` froze
       the pipeline after reset or any idle gap, because the registered
       ``tready`` was the advance enable. Nothing could reach the output and
       the FIFO filled.
     - high
     - The advance enable is the registered value of
       ``m_axis_tready || !m_axis_tvalid``, so only a refused valid beat
       freezes the pipeline.
     - ``five_tuple`` and ``gre_ipv6_tcp`` with a receiver that waits for
       ``tvalid`` (``bp_mode 1``), egress unit test
   * - 12
     - Consecutive packets that start in segment 1 with idle cycles between
       beats asked for one beat to be released (to complete the earlier
       window) and held (because the later packet continues) at once.
     - high
     - Capture reads segment 0 of the next beat when the start beat leaves,
       popping it when it may leave and only looking at it when it must
       wait.
     - ``hold``, ingress unit test
   * - 13
     - A packet whose last beat had already left the FIFO without an end
       could not be closed when the next start arrived, so it left without
       an end and could merge with the next packet.
     - high
     - The newest FIFO entry of a packet without an end is held until
       another beat is written behind it. After ``HOLD_WAIT`` cycles the
       packet is ended there, truncated, and its remainder dropped.
     - ``hold``, ingress unit test
   * - 14
     - An upset that cleared an entry's membership bit removed the entry
       from the parity check, so another entry matched and the packet left
       with wrong metadata and no error.
     - high
     - Membership is stored twice and a mismatch counts as a parity error,
       and every member root entry is checked, not only the selected one.
     - ``parity`` and ``parity_capture`` for inverted parity on match
       entries, actions, flag and TLV profiles and root entries, with the
       ``PAR_STATUS`` latch and ``irq``, and ``unit_xmatch`` and
       ``unit_root_lookup`` for a flipped membership copy
   * - 15
     - Only the first unparsed TLV region was reported, so a packet with
       four regions lost the TCP options to software.
     - medium
     - The status word has an offset, length and valid bit for the region of
       every stage.
     - ``ipv6_ext``, ``geneve``, ``tcp_options``, ``tlv_options`` (the
       nine-header packet with two parsed and two unparsed regions)
   * - 16
     - The plan gave no starting encapsulation depth, so the RTL and the
       model could disagree on which GRE of a chain ends the walk and on
       which headers write frame 0.
     - medium
     - The depth starts at 0 and the outermost headers use frame 0, as in
       the reference's metadata example. The node that would make the depth
       3 ends the walk with the limit code, so in Ethernet, IPv4 and three
       GRE-in-IPv4 layers the third GRE ends it.
     - ``exceptions``, parse stage unit test
   * - 17
     - A TLV at window bytes 248 to 255 has a type entry with ``src_off`` 4
       and 8 bytes, so its record takes bytes 252 to 259 and bytes 256 to
       259 read as zero without the truncation code, although the packet
       has data there.
     - high
     - A TLV whose matched type entry has ``src_off`` + ``len_m1`` + 1
       greater than the TLV's length fails the region with ``TLV_LENGTH``,
       in region order with the other checks, so a record never reads
       outside its own TLV. Each engine position compares the source end of
       its lowest matching entry with the length, and the engine drops the
       starts past the first failing TLV. ``rpe_tlv_checker`` asserts that
       every record stays inside its TLV.
     - ``unit_tlv`` (source end one byte before, at and one byte past the
       TLV end at every position in the three length formats, the TLV at
       window bytes 248 to 255, and a source failure against the limit),
       ``tlv_bounds``
   * - 18
     - A TLV error at stage 1 discards a later node whose lookup met a
       parity error. ``PAR_STATUS`` latches the error and ``irq`` rises, but
       the packet's status has no parity flag.
     - medium
     - The parity flag is set exactly when the walk made a parity report,
       whatever the stop point, so after such a TLV stop the status carries
       the TLV exception code and the parity flag. ``rpe_lane_checker``
       asserts that the flag equals the report on every walk.
     - ``unit_md_assemble``, ``parity_tlv_stop``
   * - 19
     - A statistics event held in a frozen pipeline would miss a read 400
       cycles later and escape a clear.
     - medium
     - No change needed. The statistics pipeline runs in every cycle and
       takes each event with its own valid, which is set only in unstalled
       cycles.
     - ``stats`` with backpressure, ``unit_stats``
   * - 20
     - A packet dropped whole at the skid FIFO is never admitted, so no
       statistics counter shows it.
     - medium
     - No change needed. ``RX_DROPPED``, ``RX_TRUNCATED`` and ``RX_STRAY``
       count those packets and beats.
     - ``overflow``, ingress unit test
   * - 21
     - An error reported after the driver read ``PAR_STATUS`` and before it
       wrote the clear is wiped by the clear, with ``PAR_COUNT``.
     - low
     - ``PAR_STATUS`` bits 0 and 1 are each write-one-to-clear and
       ``PAR_COUNT`` is cleared only by its own write. A driver that writes
       back exactly the bits it read leaves a later error in bit 0 or bit 1,
       with ``irq`` raised from either bit. A clear acts before the reports
       of its own cycle.
     - ``unit_stats`` (every start state of bits 0 and 1 against every
       write and set of reports in one cycle, and the
       ``rpe_par_capture_checker`` assertions), ``par_clear``
   * - 22
     - A driver that hashes its ``TBL_DATA`` words with a bit set above an
       entry's width gets a different digest from the block, which stores
       and hashes that bit as zero.
     - low
     - The specification states that the image words have every bit above
       the entry's width clear.
     - ``digest``, ``unit_digest``
   * - 23
     - A match entry of about 400 bits needs 13 image words, not the 12 the
       image order gives.
     - low
     - No change was needed while the match entry image was 384 bits. With
       the checksum kind it is 388 bits (a 312-bit descriptor), and the
       image order gives it 13 words.
     - ``regs_pkg``, ``digest``, ``unit_digest``
   * - 24
     - IPv4 total length 48 and UDP length 20 leave 8 bytes after the
       datagram inside the IP payload. The checksum is right over the 20
       bytes and the kernel trims to the UDP length, but a sum over the
       whole IP payload reported it bad. A UDP length above the IP payload
       was reported good where the kernel drops the packet as short.
     - high
     - The UDP range and its pseudo-header length come from the UDP length
       field, read by the UDP node's stage. A UDP length below 8 or past the
       IP end is unverified, and the bytes after the datagram are a trailer.
     - ``csum_layers`` (UDP shorter than the IP payload, good and bad, UDP
       length above the payload and below 8), ``dissect_check``
   * - 25
     - Ethernet, IPv6, a segment routing header with segments left 1, TCP.
       The pseudo-header holds the final destination, not the header's
       destination address, so a correct checksum was reported bad.
     - medium
     - An IPv6 routing node with segments left above zero marks the IP layer
       unverifiable, and its L4 check reports unverified.
     - ``csum_layers`` (segments left 0 and 1)
   * - 26
     - VXLAN over IPv6 from a tunnel endpoint that sends a zero UDP
       checksum. Reporting zero as bad over IPv6 would count every such
       packet, while the kernel accepts it at this layer.
     - medium
     - A zero UDP checksum reports none over IPv4 and IPv6 alike.
     - ``csum_layers`` (zero UDP checksums over IPv4 and IPv6)
   * - 27
     - Ethernet, IPv4, GRE and an ERSPAN header that the graph does not
       know. GRE raises the depth to 1 and the walk ends with no
       transition. The outer IPv4 chose a profile whose fields read the
       frame of the final depth, so the hash read frame 1, which is zero,
       and every such flow hashed alike. A VXLAN packet with a non-IP
       inner frame, or a tunnel walk cut by truncation or a limit, fails
       the same way.
     - high
     - The choosing node's depth is kept with the profile index, and the
       current-frame area reads the frame of that depth.
     - ``hash_tunnel``
   * - 28
     - IPv4 at stage 1 names hash profile 2, and both the stage 1 action
       and profile 2 hold bad parity. The walk ends with ``PARITY``, and a
       profile check after assembly made a second parity report from the
       same walk, which the capture path, with one report per lane, cannot
       take.
     - high
     - A named hash profile is checked at its node like the other
       profiles. A central check keeps one parity-good bit per profile for
       the stages, so a walk still makes at most one parity report.
     - ``hash_parity``
   * - 29
     - Traffic stops, the block holds no packet, and the second pass is
       switched on. The delay line's read point moves from L to L2 and
       reads entries written up to 38 cycles earlier whose framing is still
       valid, so the last packets leave again without metadata, are counted
       twice, and a departure that never had an admission can keep the
       epoch drain from ending.
     - high
     - An accepted ``PASS_CTRL`` write clears the framing valid bits of the
       delay line, the valid bits of the lane output delays and the egress
       state of the open packet, as reset does, and the read point starts
       again at the new delay. A write while a packet is held gets
       ``SLVERR``.
     - ``pass_mode`` (traffic, idle, on, traffic, idle, off, traffic, with
       a commit after each switch and a refused write), ``unit_egress``
       (switches with resumed packets in flight)
   * - 30
     - Small configuration with the default wait of 16: a 600-byte packet
       starting in segment 1 with beats 15 idle cycles apart has its bytes
       384 to 511 leave the FIFO near w + 33, while the head lanes hand
       over at w + 8, so the second pass could not be built at the
       configuration the proofs and CI use.
     - high
     - The handed-over slot waits a fixed number of cycles in a RAM before
       the window shift wherever the head lanes finish before the deep
       bound of 2 × ``HOLD_WAIT`` + 1, and L2 follows from the stages and
       the wait. An elaboration check ties them.
     - ``small_pass_gaps`` (beats at the longest allowed gap),
       ``unit_deep_capture`` (reads at exactly the bound),
       ``unit_pass_handover`` (waits of 0, 1 and 23 cycles),
       ``frame/order_pass`` (order with the second pass on at the small
       configuration, depth 40). No proof covers the latency L2.
   * - 31
     - A header ends exactly at byte 256 and the next node hands over at
       cursor 256, so a second-window offset limited to 255 could not hold
       it.
     - medium
     - The handover cursor c runs from 0 to 256, and the status word
       gives it in nine bits.
     - ``pass_bounds`` (a header ending at byte 256 followed by one the
       second pass parses, and one ending at 257), ``unit_pass_handover``
       (every cursor from 0 to 256)
   * - 32
     - The first fragment of a 4,000-byte IPv4 datagram sent over a 1,500-byte
       MTU has its IP end at byte 1,514 and a UDP length of 3,980, so the UDP
       header claims more bytes than its IP layer holds. The UDP validator
       ended the walk and the ports were lost, although the kernel
       reassembles the datagram before UDP sees it and accepts it.
     - high
     - The TCP and UDP rules that compare with the IP end apply only when
       the current IP layer is usable: present, not fragmented and with a
       known end.
     - ``valid_fragments`` (first and later IPv4 fragments and an IPv6
       fragment header, with TCP and UDP validators, against the model)
   * - 33
     - A 1,000-byte frame carries IPv4 with total length 1,400. The frame is
       longer than the window, so the packet is not held whole and the
       check against the packet end never applied, where the kernel drops
       the packet. An inner IP layer was also checked against the end of
       the frame instead of the end of the layer around it.
     - high
     - An inner IP end is compared at its node with the IP end of the
       enclosing layer. The outermost IP end of a packet not held whole
       goes to ``rpe_egress``, is compared there with the packet length at
       the end segment, leaves on ``m_axis_tiplen`` and is counted in
       ``IP_LENGTH_BAD``.
     - ``valid_ip_length`` (outer IPv4 and IPv6 lengths above, equal to
       and below the frame, in packets held whole and longer than the
       window, and an inner layer longer than its outer one)
   * - 34
     - A 200-byte frame holds Ethernet, IPv4 with total length 100 and an
       inner IPv4 with total length 120, both nodes with the IPv4 validator
       and no checksum kind. Only the IP checksum kinds open the current IP
       layer, so no layer existed at the inner node. It was taken as the
       outermost IP layer, compared with the packet end and passed, where
       the kernel drops the packet.
     - high
     - A ``WRITE`` or ``WRITE_BAD`` of a match or root entry whose
       descriptor names the IPv4 validator with any checksum kind but IPv4,
       or the IPv6 validator with any checksum kind but IPv6, is refused
       with ``SLVERR`` in cycle c, beside the validator minimum. An IP
       checksum kind without a validator stays legal.
     - ``unit_cfg`` (each IP validator with all 15 other checksum kinds on
       a match and a root entry, by ``WRITE`` and ``WRITE_BAD``, refused
       with the entry unchanged, and accepted with its own kind, at and
       above its minimum), ``valid_refusal`` (the refusal at the ports,
       and the case above with both checksum kinds set, ending at the inner
       IPv4 with rule 4)
   * - 35
     - In the 800GbE build one beat can start packets that resume in
       segments 0 and 3, so a single deep capture would need two 256-byte
       reads in one cycle from RAMs of one read port, and another beat can
       write the deep bytes of two packets into the same half RAM. Packets
       over 256 bytes arrive at up to 4/3 per cycle, so a shared capture of
       32 entries is overwritten while live.
     - high
     - One deep capture per second-pass lane (``g_deep[p]``), serving the
       packets that start in segments 2p and 2p + 1, each with its own two
       half RAMs of one write and one read port and 64 entries in the
       800GbE build. ``a_no_live_overwrite`` checks that no live entry is
       taken again, and ``a_one_full_head`` that each pair admits at most
       one full-window head per beat.
     - ``x4s_x4_pass_pairs`` (small 800GbE build: 256 beats with resuming
       packets in segments 0 and 3, and back-to-back 300- to 600-byte
       frames starting in every segment, second pass on),
       ``unit_deep_capture_800g``, and the ``ingress/full_head_four``
       proof
   * - 36
     - Two full-window heads of one beat are legal in the 800GbE build only
       in segments 0 and 3, but the checker and the proof stated no more
       than one per pair, so a capture fault that marked full heads in
       segments 1 and 3 of one beat would pass every ingress assertion.
     - low
     - ``a_full_heads_apart`` and the ``ingress/full_head`` harness assert
       that two full heads in one cycle lie in the first and the last
       segment, with invariants between any two segments of a beat in the
       harness.
     - ``ingress/full_head_four`` (``make formal``, unbounded), the ``x4s_*``
       tests with the checker bound
   * - 37
     - The statistics and match unit testbenches hold four-segment and
       six-lane cases, but no build ran them, so the four-packet statistics
       report and six comparator sets were tested only through the top.
     - low
     - Four-segment builds of both testbenches (``stats_800g`` and
       ``xmatch_800g``) in ``make test``.
     - ``unit_stats_800g``, ``unit_xmatch_800g``
