===========
S-box study
===========

The cipher pipeline of ``mz_aes`` spends one of its two stages per round on
SubBytes, so the S-box sets the length of that stage. Two forward S-box
realizations were written and compared inside the same half-round stage. GCM
uses only the forward cipher, so neither carries the inverse S-box.

Realizations
============

Composite field (shipped)
  ``rtl/aes/mz_aes_sbox.sv`` follows the structure of "Design of Advanced
  Encryption System (AES) Algorithm Using ASIC Implementation for Internet
  of Things (IoT) Devices", section 2.1: an isomorphic mapping into
  GF((2^4)^2), Stage 1 (squaring, multiplication by lambda and by the other
  half, and addition), the inversion of the resulting nibble, CombineXAXB
  (two GF(2^4) multiplications), the inverse mapping and the affine
  transformation of its Eq. 1. The nibble field is GF(2)[z]/(z^4 + z + 1)
  and the extension uses x^2 + x + lambda with lambda = 0xc. The bit
  equations of the mappings and of the nibble inverse were derived for these
  polynomials, because the printed Eq. 3 and Eq. 4 do not give an inverse
  in any of the three nibble fields of degree 4. The proof below covers the
  result.

Decode-and-multiplex table
  ``syn/sbox/mz_aes_sbox_table.sv`` is the realization with 2x2 cells of
  "Performance Assessment of an Efficient Search and Realization Technique
  of the S-Box in the AES Cryptosystem", section "A S-Box Realization
  Technique using 2x2 Cells". Three 2-4 decoders select the group, row and
  column of a cell from the upper six input bits, and a 4-1 multiplexer
  picks one of the cell's four bytes with the lower two bits. The table is
  that paper's Figure 4.

Running the study
=================

``make sbox-study`` synthesizes each realization in a SubBytes half-round
stage (``syn/sbox/mz_sbox_stage_composite.sv`` and
``syn/sbox/mz_sbox_stage_table.sv``: a 128-bit register, 16 S-boxes and a
second 128-bit register) with the synthesis hook of the build, the ASAP7 RVT
cells of the slow corner and the constraints ``syn/sbox/mz_sbox_stage.sdc``
(1,739 ps, 575 MHz). ``syn/sbox/study.py`` then reads the two summaries,
writes ``build/sbox/study.txt`` and fails unless the shipped realization is
the smallest one that meets the clock.

.. table:: SubBytes stage at 575 MHz, slow corner

   ==========================  ============  ======================  ========================
   Realization                 Area (um^2)   Worst slack, ideal       Estimate of the layout
                                             clock (ps)
   ==========================  ============  ======================  ========================
   Composite field             391.4         146.1                   met, 3 ps to spare
   Decode-and-multiplex table  533.7         50.7                    met, 103 ps to spare
   ==========================  ============  ======================  ========================

Both meet the clock, and the composite-field stage is 27% smaller, so it is
shipped. Note that its estimated margin after layout is only 3 ps. The
pipeline keeps the S-box alone in its stage for that reason: round key
addition, MixColumns and the AES-128 bypass multiplexer sit in the other
stage of each round, and the key expander registers SubWord before it
chains the round-key words.

Proofs
======

``make sbox-proof`` runs three jobs in ``formal/sbox``, with results in
``build/sbox``:

.. table:: S-box proofs

   ===================  ================================  ===================================================
   Job                  Tool                              Proves
   ===================  ================================  ===================================================
   ``figure.sby``       SymbiYosys                        The reference table gives S(0xb9) = 0x56 and the
                                                          FIPS-197 values for 0x00, 0x01, 0x53, 0x19, 0x3d,
                                                          0xc1 and 0xff
   ``composite.eqy``    eqy, SAT                          ``mz_aes_sbox`` equals the reference table
   ``table.eqy``        eqy, SAT                          ``mz_aes_sbox_table`` equals the reference table
   ===================  ================================  ===================================================

The reference table ``formal/sbox/mz_sbox_figure.sv`` is typed from Figure 4
of the second paper. The S-boxes are combinational, so each equivalence is
complete over all 256 inputs. A job that fails or does not finish within
600 s fails the target.
