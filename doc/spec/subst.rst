..
   ===========================================================================
   subst.rst : substitution datapath
   ===========================================================================

Substitution datapath
---------------------

The substitution datapath (``bpdc_subst``) turns the words that the record
store reads for each job into exactly one output record of 16 words. The
words of a job are collected in one of two record buffers. Once the job's
last word is in, the unit chooses a substitution code, rewrites the header
and time words and sends the record on sub_o with the job and the word
index. The other buffer fills with the next job meanwhile.

Output latency
~~~~~~~~~~~~~~

Output word 0 leaves 19 cycles after the job's first word is taken, when
the store delivers one word per cycle and sub_ready_i is high. The figure is
the same for present and missing records, because the store reads every
source at the same pace. A present record that reads back poisoned is
followed by its anchor in the same job, which delays that job's output by
another 16 cycles. Later jobs keep their own latency.

Substitution codes
~~~~~~~~~~~~~~~~~~

The code is taken from the last record of the job, as shown below. Every
substitute made from an anchor is held in this release, whatever the hold
mode bit (``cfg_glb_i.hold_mode``), because extrapolation is not yet built.

.. table:: Substitution codes

   =======  ==============  =================================================  ==============
   Value    Code            Last record of the job                             Counter
   =======  ==============  =================================================  ==============
   0        SUBST_NONE      Present record, read clean                         none
   1        SUBST_HELD      Anchor read clean (record missing or poisoned)     CNT_SB_HELD
   2        SUBST_EXTRAP    Not produced in this release                       CNT_SB_EXTRAP
   3        SUBST_INTERP    Not produced in this release                       CNT_SB_INTERP
   4        SUBST_NODATA    No anchor, or the anchor or record poisoned        CNT_SB_NODATA
   =======  ==============  =================================================  ==============

Record rewrite
~~~~~~~~~~~~~~

Word 0 is the record header (bpdc_rec_head_t). Its flags byte holds the code
in bits 7:5, the late bit in bit 4 and the off-nominal bit in bit 3. Bits
2:0 are written as zero. The stream field is always replaced by
``job.stream``. The other words are rewritten as in the table below.

.. table:: Output words by code

   =================  ====================  ====================  ====================
   Field              SUBST_NONE            SUBST_HELD            SUBST_NODATA
   =================  ====================  ====================  ====================
   station, status    Record                Anchor                0
   phasor count       Record                Anchor                0
   late bit           ``job.late``          0                     0
   off-nominal bit    ``job.offnom``        0                     0
   word 1 (time)      Record                Slot time             Slot time
   words 2 to 15      Record                Anchor                0
   =================  ====================  ====================  ====================

The slot time is ``job.slot.sec`` in the upper 32 bits and ``job.slot.ns``
in the lower 32 bits. A no-data record therefore carries zero frequency,
ROCOF and phasors.

Completions
~~~~~~~~~~~

Every job produces one completion on anc_o once its last word has been
taken. Completions leave in job order, and up to two can wait. The last word
of a job is not taken while both places are full.

.. table:: Completion fields

   ========  ===============================================================
   Field     Value
   ========  ===============================================================
   settled   ``job.settled``
   stream    ``job.stream``
   present   ``job.present``
   index     ``job.index``
   clean     Set when the job's present record read back without poison
   ========  ===============================================================

Counters
~~~~~~~~

CNT_SB_HELD and CNT_SB_NODATA pulse once per job with that code, in the
cycle after the job's last word is taken.
