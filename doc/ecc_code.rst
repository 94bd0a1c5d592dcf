The read code is a (137,128) extended Hamming code made affine. Codeword bits
[127:0] hold the data and bits [136:128] the check bits.

Each of codeword bits 0 to 135 has a Hamming position from 1 to 136. Check bit
j (j from 0 to 7, codeword bit 128 + j) sits at position 2^j. Data bit i sits
at the (i + 1)-th integer from 3 upward that is not a power of two, so data
bit 0 is at position 3, data bit 4 at 9 and data bit 127 at 136. Linear check
bit j is the XOR of the data bits whose position has bit j set. Check bit 8
(codeword bit 136) is the parity of the 128 data bits and check bits 7:0.

The encoder XORs the mask 0x188 into the nine check bits. The mask is the
linear check bits of all-ones data, inverted, so an erased line of 137 ones is
the codeword of all-ones data. The decoder removes the mask before it forms the
syndrome. Syndrome bits 7:0 are the XOR of the positions of all set bits among
codeword bits 0 to 135, and syndrome bit 8 is the parity of all 137 bits.

The following table gives how the decoder classifies a syndrome s.

=================================================  ==========================================
Syndrome                                           Outcome
=================================================  ==========================================
s = 0                                              no error
s[8] = 1 and s[7:0] <= 136                         single error, corrected (check bit 8 when
                                                   s[7:0] = 0, else the bit at position s[7:0])
any other nonzero s                                uncorrectable, data returned uncorrected
=================================================  ==========================================

An odd number of three or more errors can look like a single error and be
miscorrected.
