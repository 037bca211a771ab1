SEC-DED code
============

The link and pointer memories and the exchange records are protected by an
extended Hamming code, which corrects any single-bit error and detects any
double-bit error. The encoder (``rdg_secded_enc``) and the decoder
(``rdg_secded_dec``) take the data width as a parameter. For ``k`` data bits
the code adds ``r`` check bits, with ``r`` the smallest value for which
``2^r >= k + r + 1``, and one overall parity bit.

Code word
---------

The data stays in the low bits of the code word, so a reader that does not
check can take it as it is.

.. list-table::
   :header-rows: 1

   * - Bits
     - Contents
   * - ``[k-1:0]``
     - data ``d[k-1:0]``
   * - ``[k+r-1:k]``
     - check bits ``c[r-1:0]``
   * - ``[k+r]``
     - overall parity ``p``

The check bits come from the classic Hamming layout, in which every bit has a
position counted from 1. Check bit ``c[j]`` has position ``2^j``. The data bits
take the remaining positions in increasing order, so ``d[0]`` is at position 3,
``d[1]`` at 5, ``d[2]`` at 6, ``d[3]`` at 7, ``d[4]`` at 9, and so on, skipping
every power of two. Check bit ``c[j]`` is the XOR of the data bits whose
position has bit ``j`` set. The overall parity ``p`` is the XOR of all data
and check bits, so every valid code word has even parity.

The widths used in the design are:

.. list-table::
   :header-rows: 1

   * - Data bits ``k``
     - Check bits ``r``
     - Code word
   * - 5
     - 4
     - 10
   * - 7
     - 4
     - 12
   * - 9
     - 4
     - 14
   * - 14
     - 5
     - 20
   * - 16
     - 5
     - 22
   * - 24
     - 5
     - 30
   * - 40
     - 6
     - 47
   * - 64
     - 7
     - 72

As an example, take ``k = 5`` and data ``0b10110``. The set data bits are
``d[1]``, ``d[2]`` and ``d[4]``, at positions 5, 6 and 9. Then ``c[0] = 0``,
``c[1] = 1``, ``c[2] = 0`` and ``c[3] = 1``, the parity is 1, and the code word
is ``10'h356`` (``1_1010_10110``).

Decoding
--------

The decoder is combinational. It recomputes the check bits from the received
data and XORs them with the received check bits to form the Hamming syndrome
``s``, which is the position of a single flipped bit. It also takes the XOR
``q`` of all received bits, including ``p``.

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``s``
     - Result
   * - 0
     - 0
     - no error
   * - 1
     - 0
     - single error in ``p``; data unchanged
   * - 1
     - ``1 .. k+r``
     - single error at position ``s`` (a check bit if ``s`` is a power of two,
       otherwise the data bit at that position, which is corrected)
   * - 0
     - nonzero
     - double error
   * - 1
     - above ``k+r``
     - double error (three or more flips that point past the word)

``single_error_o`` is set for the single-error rows and ``double_error_o`` for
the double-error rows. ``data_o`` carries the corrected data. ``syndrome_o``
is ``{q, s}``, ``r + 1`` bits wide. Three or more flips are not always
detected, and an odd count can be taken for a single error and miscorrected.

Using the functions
-------------------

``rdg_secded.svh`` holds the same construction as functions
(``rdg_secded_check_width``, ``rdg_secded_position``, ``rdg_secded_cover`` and
``rdg_secded_encode`` for up to 64 data bits), for code that computes check
bits inside an ``always`` block. It is included inside a module body, not at
file level.
