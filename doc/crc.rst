CRC
===

We use two CRCs, a CRC-8 and a CRC-4. Both are computed by combinational
blocks (``rdg_crc8`` and ``rdg_crc4``) over one data word of ``DATA_WIDTH``
bits, and share one core (``rdg_crc``) that folds the bit-serial definition
below into an XOR tree per CRC bit.

Definitions
-----------

.. list-table::
   :header-rows: 1

   * - Name
     - Polynomial
     - Constant
     - Initial value
     - Default data width
   * - CRC-8
     - x^8 + x^2 + x + 1
     - 0x07
     - 0xFF
     - 24
   * - CRC-4
     - x^4 + x + 1
     - 0x3
     - 0xF
     - 12

Neither input nor output is reflected, and there is no final XOR. The data
word is fed most significant bit first. In bit-serial terms, the register
starts at the initial value and for each data bit, from bit ``DATA_WIDTH-1``
down to bit 0, we take ``f = reg[msb] ^ data[i]``, shift the register left by
one with a zero in, and XOR the polynomial constant into it when ``f`` is 1.
The CRC is the register after the last bit.

The same value is the remainder of a polynomial division. XOR the initial
value into the leading bits of the data word, append as many zero bits as the
CRC is wide, and divide by the generator (``0x107`` or ``0x13``). This form
only applies when the data word is at least as wide as the CRC.

Examples
--------

.. list-table::
   :header-rows: 1

   * - Code
     - Data
     - CRC
   * - CRC-8
     - ``24'h123456``
     - ``8'h57``
   * - CRC-8
     - ``24'h000000``
     - ``8'h2B``
   * - CRC-4
     - ``12'h123``
     - ``4'hA``
   * - CRC-4
     - ``12'hFFF``
     - ``4'h4``

The all-zero word does not give zero because of the initial value.
