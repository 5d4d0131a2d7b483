Ingest
======

Ingest (``lmj_ingest``) takes the sensor stream, checks every line against
the job's band count, repairs line faults by fill or by discarding, subtracts
8192 from every sample and hands complete stripes to the level-1 spectral
stage. It also starts each stripe: it takes a record slot and a coefficient
stripe buffer from control and writes the stripe's record.

The unit has three parts. The line check (``lmj_ingest_check``) follows the
sensor beat by beat and writes entries into a 16,384-entry input FIFO
(``lmj_fifo_sram``). The line assembly (``lmj_ingest_assembly``) reads the
FIFO, expands fill, emits one beat per clock and handles stripe starts, drops
and events. Because fill is expanded behind the FIFO, new input queues while
a line is being completed. ``lmj_ingest_pkg`` holds the entry type shared by
the two parts.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - Cfg, axis_req_t, axis_rsp_t
     - parameter
     - configuration and the sensor stream types
   * - clk_i, rst_ni
     - in
     - clock, active-low asynchronous reset
   * - sensor_req_i, sensor_rsp_o
     - in, out
     - AXI4-Stream slave, tready low only in reset
   * - job_start_i
     - in
     - pulse when control accepts START
   * - job_rec_i
     - in
     - record template of the job (job, bands, filter, mode, budget,
       quality plane, cube cap and the LPDDR layout), read at job_start_i
   * - job_stripes_i
     - in
     - stripes in the job, read at job_start_i
   * - abort_i
     - in
     - pulse, ends the job at once
   * - idle_timeout_i
     - in
     - IDLE_TIMEOUT register, 0 disables
   * - stripe_grant_i, grant_tag_i, grant_buffer_i
     - in
     - a free record slot and coefficient stripe buffer are offered
   * - stripe_take_o
     - out
     - pulse, the offered slot and buffer are taken
   * - rec_write_o, rec_tag_o, rec_o
     - out
     - stripe record written into slot rec_tag_o
   * - flag_set_o, flag_tag_o, fill_segments_o, fill_columns_o
     - out
     - flags and fill masks OR-ed into the record of flag_tag_o
   * - out_valid_o, out_ready_i, out_o
     - out
     - ``dwt_beat_t`` stream to the level-1 spectral stage
   * - job_active_o
     - out
     - a job is armed, receiving or still emitting
   * - ingest_idle_o
     - out
     - no job and nothing queued (STATUS bit 1)
   * - stat_discard_o, stat_fill_o, stat_drop_o
     - out
     - one-clock pulses, one per discarded sample, filled sample and
       dropped stripe
   * - log_valid_o, log_reason_o, log_stripe_o
     - out
     - error log event with its reason (``lmj_pkg::ingest_log_e``) and
       stripe number
   * - ecc_o
     - out
     - memory errors of the input FIFO, an uncorrectable word tagged with
       the stripe its older entry acts on

The sensor beat is registered once before the line check. Every event
output except stripe_take_o is registered, so it follows the beat it
describes by a few clocks. stripe_take_o is raised in the clock in which the
assembly takes the grant, and rec_write_o follows one clock later, in the
clock the stripe's first beat can leave the output at the earliest.

Normal operation
----------------

After job_start_i the first beat with tuser starts the job at line 0. Beats
before it are discarded and counted. Every beat of a line is written into
the FIFO with its position implied by order. The assembly counts line (0 to
31 within the stripe), band and pixel, and emits each sample as

    data = sample - 8192

with the beat's position, the stripe's tag, ``first`` on line 0, band 0,
pixel 0 and ``last`` on line 31, band B-1, pixel 511. A stripe therefore
always leaves whole and in order, 32 x B x 512 beats.

When the assembly reaches the first position of a stripe with data to emit,
it looks at stripe_grant_i in that clock. With a grant, it takes the slot
and buffer and writes the record.

.. list-table:: Record written at stripe start
   :header-rows: 1

   * - Field
     - Value
   * - valid
     - 1
   * - job, bands, filter, mode, budget, quality_plane, cube_cap, layout
     - from job_rec_i
   * - stripe
     - stripe number in the job
   * - last_stripe
     - stripe = JOB_STRIPES - 1
   * - coef_buffer
     - grant_buffer_i
   * - stream_area
     - bit 0 of the stripe number
   * - flags, fill_segments, fill_columns
     - 0

After the job's last line has been received, beats are discarded and counted
until the next START. job_active_o falls once the last stripe has left the
output.

FIFO entries
------------

An entry is 19 bits, a kind and a 16-bit payload, so two entries fill one
38-bit word of the FIFO's RAM.

.. list-table::
   :header-rows: 1

   * - Kind
     - Payload
     - Meaning to the assembly
   * - sample
     - sample
     - emit the sample at the next position
   * - sample, fill band
     - sample
     - emit the sample, then fill to the end of the band-line
   * - fill, sample
     - sample
     - fill to the end of the current line, then emit the sample
   * - fill, sample, fill band
     - sample
     - both fills around the sample
   * - fill line
     - none
     - fill to the end of the current line
   * - abort
     - stripe number
     - the stripe is dropped from its current position on
   * - flag
     - bit 0 overlong, bit 1 extra band-lines
     - set the flag in the current stripe's record

Every entry except abort also carries bits 1:0 of the number of the stripe
it belongs to in payload bits 15:14, above the 14-bit sample. A line start
belongs to the stripe of its new line, so a fill, sample entry that ends the
last line of a stripe carries the next stripe. The assembly uses these bits
only to find the next stripe after an uncorrectable word (see Memory
errors).

Line faults
-----------

Faults are found by the line check and repaired in the stream, so the
output keeps its shape. A filled position carries 8192 before the level
shift, that is 0 at the output. Each filled sample sets the ``fill`` flag of
its stripe, the segment bit (band / 16) in fill_segments_o and the column
bit (pixel / 32) in fill_columns_o, and pulses stat_fill_o.

.. list-table::
   :header-rows: 1

   * - Condition
     - Detected by
     - Action
   * - early tlast
     - tlast before pixel 511
     - sample written with fill to the band-line end
   * - band-line longer than 512
     - no tlast on pixel 511
     - beats up to tlast discarded and counted, overlong flag once per
       line
   * - tuser before B band-lines
     - tuser inside an unfinished line
     - the new line's first sample carries fill of the old line's rest
   * - more than B band-lines
     - beats after a complete line without tuser
     - discarded and counted, extra_bands flag once per line
   * - IDLE_TIMEOUT clocks without a beat
     - counter of idle clocks inside an unfinished line
     - fill line entry, the line counts as complete
   * - tuser after the job's last line
     - line counter
     - fill line entry for an unfinished last line, the beat discarded

A beat that arrives after an idle-timeout fill and before the next tuser is
treated as an extra band-line.

Drops
-----

A stripe that finds no grant at its start is dropped whole. Nothing of it is
emitted, its entries are read and thrown away, stat_drop_o pulses and the
error log gets reason 1 with the stripe number. The next stripe starts with
its own grant check.

If an entry of a stripe finds the FIFO full, the rest of that stripe is
dropped. The line check stops writing the stripe's entries and writes an
abort entry as soon as the FIFO has room. When the assembly reads it, it
emits a marker beat (``abort``, tag only) if the stripe had started with a
grant, sets the ``dropped`` flag in its record, pulses stat_drop_o and logs
reason 2. It then moves to the next stripe, which starts clean. Dropped
samples are not counted as discarded.

At the flight rate of 0.295 samples per clock, a line of 192 bands that
misses 96 band-lines needs 49,152 fill clocks, during which about 14,500
samples of the next line queue, so it passes without a drop. With 191
missing the fill takes 97,792 clocks, the FIFO overflows during the next
line and the stripe is dropped.

If the FIFO is still full when the next stripe begins, that stripe is
dropped as well and the abort entry names the later stripe. The assembly
then closes every stripe up to and including the one named, one per clock.
Each gets a marker if it had started with a grant, and each that was not
already dropped for want of a buffer is counted and logged with reason 2.

ABORT
-----

abort_i empties the FIFO, returns the line check to no job and ends the
assembly's job. A stripe that had started with a grant gets a marker beat
behind the beats already in the output queue. tready stays high and later
beats are discarded. The error log reason 7 is written by control.

Memory errors
-------------

The input FIFO marks both entries of a RAM word read with an uncorrectable
error. The assembly uses a marked entry with the kind it was read with,
except that a marked abort entry or an unused kind is taken as a plain
sample. A payload flip in an abort entry could otherwise close any number of
stripes. The stripe bits of a marked entry are ignored. A marked entry sets
``ecc_error`` in the record of the stripe it acts on, through flag_set_o
like the other stripe flags.

A flipped kind can fill more or fewer positions than the line check meant,
so the assembly can run ahead of the stripe's entries or fall behind them.
It gets back in step at the next stripe from the stripe bits of the
unmarked entries that follow, and never waits for entries that will not
come. The step of an entry is its stripe bits minus bits 1:0 of the stripe
being assembled, modulo 4.

.. list-table:: Getting back in step
   :header-rows: 1

   * - Condition
     - Action
   * - unmarked entry other than abort with step 1 or 2
     - fill to the end of the current stripe, then use the entry in the
       next stripe
   * - unmarked sample or fill entry with step 3
     - read and thrown away
   * - no job entry left (line check idle, FIFO empty) while the job still
       has positions, after a marked entry in the job
     - fill the job's remaining positions

A fill, sample entry with step 1 on the last line of a stripe is the normal
end of a short line, and its fill is the same as the table's. Every other
fill or discard of the table sets ``ecc_error`` on the stripe it is made
in. A discard at a stripe start flags the previous stripe, whose entries it
belongs to. These fills set the fill flag and masks and pulse stat_fill_o
like any other fill. Without a marked entry none of the table's cases can
occur, and an assertion checks this.

The stripe that a marked entry acts on is flagged. A stripe that starts
before an unmarked sample has followed the marked entry in its own stripe
is flagged as well, because the marked entry may have been its first entry
and its samples may then have moved. Every other stripe of the job is
emitted exactly as without the error, unless the marked entry may have been
an abort entry (see below). A marked sample whose kind was not
hit therefore leaves every other position of its stripe in place, while a
hit kind moves the stripe's later samples up to the stripe's end.

.. list-table:: Stripe a marked entry acts on
   :header-rows: 1

   * - Entry
     - Stripe flagged
     - Tag of the event, for the older entry
   * - sample, with or without fill
     - the stripe of each beat it produces, that is, of the sample and of
       the fill before or after it
     - the stripe the sample lands in
   * - abort or unused kind, used as a sample
     - the stripe the sample lands in
     - the same
   * - fill line
     - the stripe it fills
     - the same
   * - fill line at a line start
     - the stripe in progress
     - the same, none at a stripe start
   * - flag
     - the stripe whose record takes the flag
     - the same
   * - any entry of a stripe without a grant, an entry read after the job's
       last stripe
     - none, because no record takes it
     - none

Corrected words are reported on ecc_o at the RAM read. An uncorrectable word
is reported two clocks after its older entry leaves the FIFO, with the tag
given in the table. The event therefore follows the record write of a
stripe that starts with that entry, so control finds the stripe's job and
stripe number when it logs the error. The event also has no tag when
abort_i empties the FIFO before the older entry leaves it.

An abort entry that is marked is not acted on, so the stripes it names are
not dropped or logged with reason 2. They are emitted whole instead, from
the entries that follow and from fill. Because the stripe bits count modulo
4, the entries that follow can land in a wrong stripe without a step that
shows it once the abort entry named three or more stripes. The unit
therefore counts the abort entries written into the FIFO and not yet read
without a mark. The count is cleared by abort_i and at job start. When a
marked entry is used while the count is not zero, the entry may have been
an abort entry, and every stripe of the job that starts after it is flagged
``ecc_error``. Getting back in step is unchanged, so the job still ends on
its own. The rule also flags stripes that are exact, for example when the
abort entry was queued behind the marked entry and is read clean later.

Verification
------------

The testbench in ``dv/ingest`` builds the sensor stream from a list of line
descriptions and, from the same descriptions, a model of the job written
from the interface chapter: the expected sample or fill at every position of
every line, the flags and fill masks of every stripe, the discard count, the
dropped stripes and the error log. It acts as control, offering grants with
rotating tags and buffers and collecting records and flags. Every output
beat is checked against the model in order (position, data, tag, first,
last), and each job ends with checks of the records, flags, fill masks,
counters, the error log and the return to idle.

.. list-table::
   :header-rows: 1

   * - Run
     - Jobs
   * - 1
     - clean lines at 16 bands with samples before START, before the first
       tuser and after the job; no grant for the middle of three stripes;
       reset in mid-line and a clean job after it; one job of 16 bands at
       the flight rate with every line fault (short and long band-lines at
       the first, middle and last band, missing band-lines down to one,
       extra band-lines, idle timeout in the middle and on the last sample);
       a job whose last line stops mid-band, closed by the idle timeout
       alone
   * - 2
     - clean lines at 192 bands; 96 of 192 band-lines missing on two lines
       at the flight rate, no drop; one line of 192 with 191 missing, the
       stripe dropped with a marker and the next stripe clean
   * - 3
     - four jobs of three stripes at 16 bands, each with two payload bits
       flipped in one FIFO word that is read while the stripe before it is
       still assembled: the first word of stripe 1, the same with no grant
       for stripe 1, the word across the start of stripe 1, and the word
       holding the overlong flag of line 40. The samples count the job's
       positions, so the bench traces the word to its place in the job. The
       flipped sample is checked as read, every other position exactly, and
       the stripe flags, the uncorrectable events and the stripe they name
       against the rules above
   * - 4
     - nine jobs of three stripes at 16 bands, each with two bits flipped in
       the word holding the one entry of a given kind, so that it is read
       as another kind: a sample read as a flag (in stripe 1 and in the
       last stripe), sample and band fill, fill and sample, and both fills
       read as a sample, a fill line read as a sample (in stripe 1 and in
       the last stripe), a flag read as an abort, and the abort entry of an
       overflow late in stripe 1 read as a flag. Each job must end without
       ABORT, with every stripe emitted whole and in place, the stripe of
       the entry flagged, the next stripe exact unless flagged, every other
       stripe exact and unflagged, and one uncorrectable event logged with
       the entry's stripe
   * - 5
     - two jobs of seven stripes at 16 bands, each with an overflow late in
       stripe 1 that drops three and four stripes in a row, and two bits
       flipped in the word of its abort entry so that the entry is read as
       a flag and as a sample. Each job must end without ABORT and without a
       marker, with every stripe emitted whole and in place, stripe 1
       flagged, every later stripe exact or flagged, and one uncorrectable
       event logged with stripe 1

``make test-ingest`` runs all five in Verilator with line coverage, and
``make test-ingest-sim`` runs all but the second in the four-state
simulator.
