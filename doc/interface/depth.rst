Depth arithmetic
----------------

The depth unit reduces each 8x8 block of the depth surface to its nearest sample and converts that one sample to a block depth code. Every sample is first cleaned and turned into ``d``, an unsigned fraction of full scale in units of 2^-24. The block keeps the nearest ``d`` of its samples inside the frame, and only that value goes through the conversion. All intermediates below are exact unless a truncation is written.

Sample cleaning
~~~~~~~~~~~~~~~

A D16 sample ``x`` has no special values. Its fraction is ``d = (x << 8) + (x >> 8)``, so 0x0000 gives 0 and 0xFFFF gives 0xFF_FFFF.

A D32F sample is cleaned on its bit pattern before anything else, in the order of the table. The outcome depends on the direction of the job (word 9 bit 1), and the far value is +0.0 for reversed depth and 1.0 for forward depth.

=================================================  ====================  ====================
Sample                                             Reversed              Forward
=================================================  ====================  ====================
NaN of either sign (exponent 255, fraction not 0)  +0.0 (far value)      1.0 (far value)
+infinity (0x7F80_0000)                            +0.0 (far value)      1.0 (far value)
-infinity (0xFF80_0000)                            +0.0 (far value)      1.0 (far value)
-0.0 and every other value with bit 31 set         +0.0                  +0.0
+0.0 and positive denormals (exponent 0)           +0.0                  +0.0
above 1.0 (0x3F80_0001 to 0x7F7F_FFFF)             1.0 (0x3F80_0000)     1.0 (0x3F80_0000)
normal values from 2^-126 to 1.0                   unchanged             unchanged
=================================================  ====================  ====================

A cleaned sample is +0.0, 1.0 or a positive normal number, so its bit pattern orders like its value. Its fraction is ``d = 0`` for +0.0 and ``d = 2^24`` for 1.0. For a normal value with exponent field ``E`` (1 to 126) and ``M = 2^23 + fraction``, let ``h = 126 - E``. Then ``d = M`` for ``h = 0``, ``d = (M + 2^(h-1)) >> h`` for ``h`` from 1 to 24 (round half up), and ``d = 0`` for larger ``h``. For example, 0.25 (0x3E80_0000) gives 0x40_0000, and 2^-30 gives 0.

Note that D16 full scale is ``d = 0xFF_FFFF`` while D32F full scale is ``d = 2^24``. We keep the D16 expansion one short of 2^24 so that ``d`` of every D16 sample is within 2^-24 of ``x / 65535``.

Reduction
~~~~~~~~~

The nearest sample of a block is the largest ``d`` of its samples inside the frame (``x < W`` and ``y < H``) for reversed depth, and the smallest for forward depth. Samples outside the frame are read with their tile and ignored, whatever they hold. Every block of the block depth surface has at least one sample inside the frame.

A block is far when its nearest sample is the far value of its direction, which is ``d = 0`` for reversed depth and full scale (``0xFF_FFFF`` for D16, ``2^24`` for D32F) for forward depth. A far block gets code 0xFFFF without a conversion. A cleared reversed buffer (all +0.0 or 0x0000) and a cleared forward buffer (all 1.0 or 0xFFFF) are therefore far everywhere, and so is a block whose samples are all NaN.

Conversion
~~~~~~~~~~

The block depth is ``Z = A / (B + s·d)`` in millimetres, where ``A`` is word 16 in 1/256 mm, ``B`` is word 17 in units of 2^-24 and ``s·d`` is ``+d`` or ``-d`` by word 18 bit 0. In integers, ``Z = A · 2^16 / N`` mm with ``N = B + d`` or ``N = B - d``. The unit computes it as follows.

#. ``N`` is formed exactly as a signed number. A block with ``N <= 0`` gets code 0xFFFF. A job with ``A = 0`` gives code 0x0000 for every block that is not far and has ``N > 0``.
#. ``kA`` is the index of the leading one of ``A`` (0 to 31), and the 16-bit mantissa is ``MA = A >> (kA - 15)`` for ``kA >= 15`` and ``MA = A << (15 - kA)`` otherwise. The bits shifted out are dropped.
#. ``kN`` is the index of the leading one of ``N`` (0 to 32), and the 24-bit mantissa is ``MN = N >> (kN - 23)`` for ``kN >= 23`` and ``MN = N << (23 - kN)`` otherwise, again truncated.
#. ``R`` is the reciprocal of ``MN`` as under `Reciprocal`_, with ``2^23 <= R <= 2^24``. ``R = 2^24`` only for ``MN = 2^23``. Its 16-bit mantissa is ``MR = 2^15`` with ``kR = 24`` when ``R = 2^24``, and ``MR = R >> 8`` with ``kR = 23`` otherwise.
#. ``P = MA · MR`` is a 16x16 product with ``2^30 <= P < 2^32``. ``j`` is 31 when bit 31 of ``P`` is set and 30 otherwise.
#. The exponent of the code is ``e = j + kA + kR - kN - 33``.
#. For ``e >= 1`` the mantissa is rounded half up to 11 bits below the leading one, ``t = (P + 2^(j-12)) >> (j - 11)``, which lies from 2048 to 4096. When the rounding carries (``t = 4096``), ``t`` becomes 2048 and ``e`` grows by one. The code is ``e · 2048 + (t - 2048)``. A code of 0xFFFF or more (``e`` of 32 or more, or ``e = 31`` with ``t = 4095``) is held at 0xFFFE.
#. For ``e <= 0`` the value lies below 1/16 mm and the code is ``(P + 2^(g-1)) >> g`` with ``g = j - e - 10``. This gives the mantissa of exponent 0 directly, and a result of 2048 reads as exponent 1 and mantissa 0, which is the right value.

For example, a reversed job with ``A = 64,000`` (250 mm), ``B = 0`` and a nearest sample of 0.0625 (``d = 2^20``) has ``N = 2^20``, ``kA = 15``, ``MA = 0xFA00``, ``kN = 20``, ``MN = 0x80_0000``, ``R = 2^24``, ``MR = 0x8000``, ``kR = 24``, ``P = 0x7D00_0000``, ``j = 30`` and ``e = 16``. Then ``t = 4000`` and the code is 0x87A0, which is (2048 + 1952) · 2^0 = 4,000 mm. With ``A = 2,560`` (10 mm) and ``B = 0``, the D16 sample 0x2000 gives ``d = 0x20_0020`` and the code 0x5A00, 80 mm, against 79.9988 mm from ``x / 65535``.
