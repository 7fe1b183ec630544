Codec format
============

The slice compresses each 128-byte block on its own with a word-granular LZSS
code. Symbols are 32-bit words, a back-reference can only name a word of the
same block, and two shortcuts cover the most common patterns: a zero word and
a word equal to the one before it. A block is stored in the data array, and in
variant U in DRAM, as 0 to 4 segments of 32 bytes. This document gives the
format bit by bit. The compressor and decompressor in the RTL and the C++
codec of the testbench implement it independently, and they must agree on
every bit of every image.

Words and segments
------------------

A block holds 32 words. Word ``i`` is made of block bytes ``4i`` to ``4i+3``,
little-endian, so byte ``4i`` is bits 7:0 of the word.

The stored form of a block is a sequence of 32-bit image words. Image word
``w`` sits in segment ``w / 8`` at bits ``32 (w mod 8) + 31`` down to
``32 (w mod 8)``. A block of size ``n`` owns exactly the image words 0 to
``8n - 1``.

Sizes
-----

Every stored block has a size from 0 to 4.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Size
     - Form
     - Contents
   * - 0
     - all zero
     - No segment is held. Every word of the block is zero.
   * - 1 to 3
     - compressed
     - A compressed image of that many segments, laid out as below.
   * - 4
     - raw
     - The block itself. Segment ``s`` holds block bytes ``32s`` to ``32s+31``.

Raw is the only 4-segment form. Note that segment ``s`` of a raw block is the
same as image words ``8s`` to ``8s+7`` when the block's words are taken as the
image.

Word types
----------

Each of the 32 words gets a 2-bit type.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Type
     - Meaning
   * - ``00``
     - zero
     - The word is zero.
   * - ``01``
     - repeat
     - The word equals word ``i - 1``.
   * - ``10``
     - back-reference
     - The word equals the word named by its 5-bit index, which must be a
       literal earlier in the block.
   * - ``11``
     - literal
     - The word is stored in full in the literal section.

Image layout
------------

A compressed image has three sections, one after the other.

Type map
   Image words 0 and 1 form a 64-bit type map. The type of word ``i`` is at
   map bits ``2i+1`` and ``2i``, where map bit ``k`` is bit ``k mod 32`` of
   image word ``k / 32``. Image word 0 therefore holds the types of words 0 to
   15, and image word 1 those of words 16 to 31.

Literals
   The literal words follow in ascending word order, the first at image
   word 2. With ``lit`` literals they fill image words 2 to ``lit + 1``.

Back-reference indices
   Each back-reference has a 5-bit index that names a word position (0 to
   31). The indices are packed in ascending order of the words that carry
   them, into a bit string that starts at bit 0 of image word ``lit + 2``.
   Index ``k`` takes bits ``5k`` to ``5k+4`` of that string, least
   significant bit first, and bit ``b`` of the string is bit ``b mod 32`` of
   image word ``lit + 2 + b / 32``. An index can therefore straddle two image
   words.

Padding
   Every bit after the last index, up to the end of the last segment, is
   zero.

With ``lit`` literals and ``br`` back-references the image length in words
and the size are:

.. code-block:: text

   L    = 2 + lit + ceil(5 x br / 32)
   size = ceil(L / 8)

A block that is not all zero has at least one literal (its first nonzero
word), so ``L`` is at least 3 and the size at least 1.

Encoder
-------

The encoder assigns the types word by word from word 0 up, taking the first
rule that applies:

1. zero, if the word is zero;
2. repeat, if ``i > 0`` and the word equals word ``i - 1``;
3. back-reference, if an earlier word holds the same value; the index is the
   position of the first word of the block with that value;
4. literal.

The first occurrence of a nonzero value is always a literal, so every
back-reference names a literal. The encoder then computes the size:

* a block whose words are all zero has size 0 and no image;
* a block whose image length ``L`` is 24 words or fewer is stored as a
  compressed image of ``ceil(L / 8)`` segments;
* any other block is stored raw with size 4, and the slice marks its tag
  incompressible.

The encoder has no other freedom. Two correct encoders give the same image
for every block.

Decoder
-------

The decoder is given the size and the stored segments. Size 0 gives a block
of zeros and size 4 gives the segments unchanged. For sizes 1 to 3 it reads
the type map, counts the literals and back-references, and rebuilds the words
in order: a zero word is zero, a repeat copies the decoded word ``i - 1``, a
back-reference copies the word its index names, and a literal takes the next
entry of the literal section.

The decoder reports a format error, which the slice treats as an
uncorrectable data error, for any of these images:

* word 0 has the type repeat;
* a back-reference index is not below the position of its own word;
* a back-reference index names a word whose type is not literal;
* the image length ``L`` computed from the type map exceeds ``8 x size``.

Padding bits are not checked, and a size larger than the image needs is not
an error. The decoded data that comes with a format error is not defined and
is never returned to a requester.

Worked examples
---------------

Each example lists the words of the block (hexadecimal, word 0 first) and the
image words. Padding words of zero are shown where they complete a segment.

All zero
   Every word is 0. Size 0, no image.

All words equal
   Every word is ``12345678``. Word 0 is a literal and words 1 to 31 are
   repeats, so ``lit = 1``, ``br = 0``, ``L = 3`` and the size is 1.

   .. code-block:: text

      55555557 55555555 12345678 00000000 00000000 00000000 00000000 00000000

One nonzero word
   Word 5 is ``DEADBEEF`` and the others are zero. Size 1.

   .. code-block:: text

      00000C00 00000000 DEADBEEF 00000000 00000000 00000000 00000000 00000000

Mixed types
   The words are ``5 5 0 7 5 9 9 7`` followed by 24 zeros. Their types are
   literal, repeat, zero, literal, back-reference to 0, literal, repeat and
   back-reference to 3. There are three literals and two indices, which pack
   as ``0 | 3 << 5``. ``L = 6`` and the size is 1.

   .. code-block:: text

      00009EC7 00000000 00000005 00000007 00000009 00000060 00000000 00000000

Alternating pair
   The words alternate between ``AAAA0001`` and ``BBBB0002``. Words 0 and 1
   are literals, and words 2 to 31 are back-references to 0 and 1 in turn.
   The 30 indices take 150 bits, so ``L = 2 + 2 + 5 = 9`` and the size is 2.
   Several indices straddle image words.

   .. code-block:: text

      AAAAAAAF AAAAAAAA AAAA0001 BBBB0002 02008020 00802008 80200802 20080200
      00020080 00000000 00000000 00000000 00000000 00000000 00000000 00000000

Array of 64-bit integers
   The block holds the 64-bit values 0 to 15, so even words count from 0 to 15
   and odd words are zero. Words 0 and 1 are zero, and the 15 even words from
   2 up are literals. ``L = 17`` and the size is 3.

   .. code-block:: text

      33333330 33333333 00000001 00000002 00000003 00000004 00000005 00000006
      00000007 00000008 00000009 0000000A 0000000B 0000000C 0000000D 0000000E
      0000000F 00000000 00000000 00000000 00000000 00000000 00000000 00000000

Largest compressed image
   Words 0 to 21 hold 1 to 22 and words 22 to 31 are zero. The 22 literals
   give ``L = 24``, which fills three segments exactly.

   .. code-block:: text

      FFFFFFFF 00000FFF 00000001 00000002 00000003 00000004 00000005 00000006
      00000007 00000008 00000009 0000000A 0000000B 0000000C 0000000D 0000000E
      0000000F 00000010 00000011 00000012 00000013 00000014 00000015 00000016

Raw fallback
   Words 0 to 22 hold 1 to 23 and the rest are zero. The 23 literals give
   ``L = 25``, so the block is stored raw with size 4 and its four segments
   are the block itself.
