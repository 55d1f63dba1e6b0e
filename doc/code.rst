..
   ===========================================================================
   code.rst : QC-LDPC code section of the specification
   ===========================================================================

Code
=======

The sector is protected by a quasi-cyclic LDPC code of length n = 36,864 and
dimension k = 33,792, which adds 3,072 parity bits (rate 0.917). The
parity-check matrix H is a base matrix of 12 block rows (layers) and 144 block
columns, in which every entry is either a zero block or a 256 x 256 circulant.
Block columns 0 to 131 carry the information bits and have weight 3. Block
columns 132 to 143 carry the parity bits and form a staircase. The base matrix
holds 421 circulants.

The base matrix and the decoder schedule are generated once and compiled into
the RTL as constant tables. The shifts of the information columns are chosen
by the generator and are given only by those tables.

Circulants and bit numbering
--------------------------------

Codeword bit n = 256j + i is bit i of block column j, and x_j denotes the
256-bit block of column j. A circulant with shift s has its ones at row i,
column (i + s) mod 256 of its block. Check i of layer r therefore sees bit
x_j[(i + s) mod 256] of every block column j that has a circulant in layer r.

With the rotation

.. math::

   \mathrm{rot}(x, s)[i] = x[(i + s)\ \mathrm{mod}\ 256]

the 256 checks of layer r are

.. math::

   \bigoplus_{j \in \mathrm{layer}\ r} \mathrm{rot}(x_j, s_{r,j}) = 0

where s_{r,j} is the shift of the circulant in layer r and column j.

Layers and groups
---------------------

Every layer belongs to one of three groups. The assignment is shown in the
table below.

======= === === === === === === === === === === === ===
Layer   0   1   2   3   4   5   6   7   8   9   10  11
Group   A   B   C   A   B   C   B   A   C   A   B   C
======= === === === === === === === === === === === ===

Every block column has at most one circulant in each group. An information
column therefore has exactly one circulant in each group, and every layer
holds 33 information circulants. The parity columns meet the same rule.

The base matrix has no 4-cycle. For any two columns c1 and c2 and any two
layers r1 and r2 in which all four circulants exist,

.. math::

   s_{r_1,c_1} - s_{r_2,c_1} \neq s_{r_1,c_2} - s_{r_2,c_2} \quad (\mathrm{mod}\ 256)

so the expanded Tanner graph has a girth of at least 6.

In the generated matrix no information column has circulants in two layers
that are consecutive in processing order (layers 11 and 0 count as
consecutive). This is a property of the present tables and not a rule of the
code.

Parity part and encoding
----------------------------

The parity columns are listed in the table below. A shift of 0 is the
identity.

============== ================ ===========
Block column   Layers           Shifts
============== ================ ===========
132            0, 6, 11         1, 0, 1
132 + t        t - 1, t         0, 0
============== ================ ===========

Here t runs from 1 to 11. Block column 132 + t carries the parity block p_t,
and block column 132 carries p_0.

The encoder first forms one accumulator per layer from the information
blocks,

.. math::

   \mathrm{acc}_r = \bigoplus_{j < 132,\ j \in \mathrm{layer}\ r}
   \mathrm{rot}(x_j, s_{r,j})

and then the parity blocks in order:

.. math::

   p_0 &= \mathrm{acc}_0 \oplus \mathrm{acc}_1 \oplus \cdots \oplus \mathrm{acc}_{11} \\
   p_1 &= \mathrm{acc}_0 \oplus \mathrm{rot}(p_0, 1) \\
   p_{t+1} &= \mathrm{acc}_t \oplus p_t, \quad t = 1, \ldots, 10,\ t \neq 6 \\
   p_7 &= \mathrm{acc}_6 \oplus p_6 \oplus p_0

The last layer is then met without further work, because the twelve layers
added together leave p_0 alone.

Decoder schedule
--------------------

An iteration processes the layers in order 0 to 11, one circulant per cycle,
so it takes 421 cycles. Layer 6 holds 36 circulants and every other layer 35.

Among the first 8 circulants of layer L (positions 0 to 7), no column may
have a circulant in layer L - 1. For layer 0 the rule applies to layer 11 of the previous
iteration.

Within a layer the generated schedule places the column that is shared with
the next layer first, the information columns in ascending order after it, and
the column that is shared with the previous layer last. Only parity columns
are shared between consecutive layers, so a column written by the previous
layer is read only in the last cycle of the layer.

Constant tables
-------------------

The tables are held in the package ``flw_code_pkg``. Its constants are listed
in the table below.

========================= ======================= ========== =====================================
Constant                  Type                    Entries    Content
========================= ======================= ========== =====================================
``CODE_LAYERS``           ``int unsigned``        1          12
``CODE_COLUMNS``          ``int unsigned``        1          144
``CODE_INFO_COLUMNS``     ``int unsigned``        1          132
``CODE_PARITY_COLUMNS``   ``int unsigned``        1          12
``CODE_Z``                ``int unsigned``        1          256
``CODE_EDGES``            ``int unsigned``        1          421
``CODE_GROUPS``           ``int unsigned``        1          3
``CODE_OTHERS``           ``int unsigned``        1          2
``CODE_LAYER_LENGTH_MAX`` ``int unsigned``        1          36
``CODE_LAYER_GROUP``      ``code_group_e``        12         group of each layer
``CODE_LAYER_START``      ``code_edge_index_t``   12         first schedule entry of each layer
``CODE_LAYER_LENGTH``     ``code_layer_length_t`` 12         circulants in each layer
``CODE_SCHEDULE``         ``code_edge_t``         421        schedule in processing order
``CODE_COLUMN_CIRCS``     ``code_circ_t``         144 x 3    circulants of each column by group
========================= ======================= ========== =====================================

The widths ``CODE_LAYER_W``, ``CODE_COLUMN_W``, ``CODE_SHIFT_W``,
``CODE_EDGE_W``, ``CODE_LAYER_LENGTH_W`` and ``CODE_GROUP_W`` size the types
``code_layer_t``, ``code_column_t``, ``code_shift_t``, ``code_edge_index_t``,
``code_layer_length_t`` and ``code_group_e``.

A ``code_circ_t`` holds a valid flag, a layer and a shift. Slot g of
``CODE_COLUMN_CIRCS`` holds the circulant of group g (A, B, C), and an unused
slot is all zero. A ``code_edge_t`` holds the layer, column and shift of one
circulant, the flags ``first_in_layer`` and ``last_in_layer``, and the other
circulants of the same column in ``others``. Entry ``others[0]`` is the next
circulant of the column in processing order after this one, wrapping into the
next iteration, and ``others[1]`` the one after that. A parity column of
weight 2 leaves ``others[1]`` invalid.

Generation and checks
-------------------------

The package is written by the generator ``scripts/gen_code.py`` (``make
code-gen``), which uses a fixed seed and gives the same bytes on every run.
The file is committed together with its generator and is not edited by hand.

``make code-check`` runs ``scripts/check_code.py``, which reads the tables
from the package text and fails on any of the following:

- the package differs from a fresh run of the generator,
- a dimension, the layer groups, the information column weights or the
  staircase does not match this section,
- a column has two circulants in one group,
- the base matrix breaks the shift rule of section 7.2, or two checks of the
  expanded H share more than one bit,
- the schedule breaks the rule of section 7.4, or disagrees with the column
  table in a shift, a flag, a layer start, a layer length or ``others``,
- H over GF(2) has a rank below 3,072,
- one of three random information words, encoded as in section 7.3, gives a
  nonzero syndrome.

The rank is taken on the 3,072 parity columns of H, because elimination over
all 36,864 columns is twelve times as wide. A parity part of full rank gives H
full row rank.

The results of ``make code-check`` are given in the table below.

============================================ ==================== ============
Quantity                                     Result               Required
============================================ ==================== ============
4-cycles                                     0                    0
6-cycles in the expanded Tanner graph        0                    no target
Rank of H                                    3,072                3,072
Earliest read of a previous-layer column     position 34          8 or later
Encoded words with zero syndrome             3 of 3               3 of 3
============================================ ==================== ============
