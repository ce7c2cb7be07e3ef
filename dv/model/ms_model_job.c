/* ==========================================================================
 * ms_model_job.c : whole-job model, memory and streams
 * ========================================================================== */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ms_model.h"
#include "ms_model_int.h"

/* ==========================================================================
 * Sparse memory
 * ========================================================================== */
#define PAGE_BITS 12
#define PAGE_SIZE (1 << PAGE_BITS)

typedef struct {
    uint64_t number;
    uint8_t data[PAGE_SIZE];
    uint32_t stamp[PAGE_SIZE];
} page_t;

typedef struct {
    uint64_t key;
    int used;
    int value;
} beat_mark_t;

static page_t **pages;
static size_t page_slots;
static size_t page_count;

static beat_mark_t *marks;
static size_t mark_slots;
static size_t mark_count;

static uint32_t job_stamp = 1;

static size_t hash64(uint64_t v, size_t slots)
{
    v ^= v >> 33;
    v *= 0xff51afd7ed558ccdull;
    v ^= v >> 33;
    return (size_t)(v & (slots - 1));
}

static page_t *page_find(uint64_t number, int create)
{
    size_t i;

    if (page_slots == 0) {
        if (!create)
            return NULL;
        page_slots = 1024;
        pages = (page_t **)calloc(page_slots, sizeof(page_t *));
    }
    for (i = hash64(number, page_slots);; i = (i + 1) & (page_slots - 1)) {
        if (!pages[i])
            break;
        if (pages[i]->number == number)
            return pages[i];
    }
    if (!create)
        return NULL;

    if (2 * (page_count + 1) > page_slots) {
        page_t **old = pages;
        size_t old_slots = page_slots;
        size_t j;
        page_slots *= 2;
        pages = (page_t **)calloc(page_slots, sizeof(page_t *));
        for (j = 0; j < old_slots; j++)
            if (old[j]) {
                size_t k = hash64(old[j]->number, page_slots);
                while (pages[k])
                    k = (k + 1) & (page_slots - 1);
                pages[k] = old[j];
            }
        free(old);
        for (i = hash64(number, page_slots); pages[i];
             i = (i + 1) & (page_slots - 1))
            ;
    }
    pages[i] = (page_t *)calloc(1, sizeof(page_t));
    pages[i]->number = number;
    page_count++;
    return pages[i];
}

void ms_model_mem_reset(void)
{
    size_t i;

    for (i = 0; i < page_slots; i++)
        free(pages[i]);
    free(pages);
    pages = NULL;
    page_slots = 0;
    page_count = 0;
    free(marks);
    marks = NULL;
    mark_slots = 0;
    mark_count = 0;
}

void ms_model_mem_write(uint64_t addr, int byte)
{
    page_t *p = page_find(addr >> PAGE_BITS, 1);
    p->data[addr & (PAGE_SIZE - 1)] = (uint8_t)byte;
    p->stamp[addr & (PAGE_SIZE - 1)] = 0;
}

int ms_model_mem_read(uint64_t addr)
{
    page_t *p = page_find(addr >> PAGE_BITS, 0);
    return p ? p->data[addr & (PAGE_SIZE - 1)] : 0;
}

int ms_model_job_wrote(uint64_t addr)
{
    page_t *p = page_find(addr >> PAGE_BITS, 0);
    return p ? p->stamp[addr & (PAGE_SIZE - 1)] == job_stamp : 0;
}

/* Job writes carry the job stamp; returns 1 when the job wrote it before */
static int job_write(uint64_t addr, int byte)
{
    page_t *p = page_find(addr >> PAGE_BITS, 1);
    size_t o = addr & (PAGE_SIZE - 1);
    int again = p->stamp[o] == job_stamp;
    p->data[o] = (uint8_t)byte;
    p->stamp[o] = job_stamp;
    return again;
}

static uint32_t rd32(uint64_t addr)
{
    return (uint32_t)ms_model_mem_read(addr) |
           ((uint32_t)ms_model_mem_read(addr + 1) << 8) |
           ((uint32_t)ms_model_mem_read(addr + 2) << 16) |
           ((uint32_t)ms_model_mem_read(addr + 3) << 24);
}

static void wr32(uint64_t addr, uint32_t v)
{
    int i;
    for (i = 0; i < 4; i++)
        job_write(addr + i, (int)((v >> (8 * i)) & 0xFF));
}

/* ==========================================================================
 * Read error marks, one per 32-byte beat
 * ========================================================================== */
static beat_mark_t *mark_slot(uint64_t beat)
{
    size_t i;
    for (i = hash64(beat, mark_slots);; i = (i + 1) & (mark_slots - 1))
        if (!marks[i].used || marks[i].key == beat)
            return &marks[i];
}

void ms_model_read_error(uint64_t addr, int resp)
{
    uint64_t beat = addr & ~(uint64_t)31;
    beat_mark_t *m;

    if (mark_slots == 0) {
        mark_slots = 256;
        marks = (beat_mark_t *)calloc(mark_slots, sizeof(beat_mark_t));
    }
    if (2 * (mark_count + 1) > mark_slots) {
        beat_mark_t *old = marks;
        size_t old_slots = mark_slots;
        size_t j;
        mark_slots *= 2;
        marks = (beat_mark_t *)calloc(mark_slots, sizeof(beat_mark_t));
        for (j = 0; j < old_slots; j++)
            if (old[j].used)
                *mark_slot(old[j].key) = old[j];
        free(old);
    }
    m = mark_slot(beat);
    if (!m->used)
        mark_count++;
    m->used = 1;
    m->key = beat;
    m->value = resp & 3;
}

static int beat_resp(uint64_t beat)
{
    beat_mark_t *m;
    if (mark_slots == 0)
        return 0;
    m = mark_slot(beat & ~(uint64_t)31);
    return m->used ? m->value : 0;
}

/* ==========================================================================
 * Streams
 * ========================================================================== */
typedef struct {
    uint32_t lo;
    uint32_t hi;
    int last;
} beat_t;

typedef struct {
    beat_t *beat;
    size_t count;
    size_t size;
    size_t head;
} stream_t;

static stream_t apri;
static stream_t extr;

static void stream_push(stream_t *s, uint32_t lo, uint32_t hi, int last)
{
    if (s->count == s->size) {
        s->size = s->size ? 2 * s->size : 1024;
        s->beat = (beat_t *)realloc(s->beat, s->size * sizeof(beat_t));
    }
    s->beat[s->count].lo = lo;
    s->beat[s->count].hi = hi;
    s->beat[s->count].last = last;
    s->count++;
}

static void stream_clear(stream_t *s)
{
    s->count = 0;
    s->head = 0;
}

void ms_model_apri_reset(void)
{
    stream_clear(&apri);
}

void ms_model_apri_push(unsigned int lo, unsigned int hi, int last)
{
    stream_push(&apri, lo, hi, last != 0);
}

int ms_model_apri_left(void)
{
    return (int)(apri.count - apri.head);
}

int ms_model_apri_tell(void)
{
    return (int)apri.head;
}

void ms_model_apri_seek(int position)
{
    if (position >= 0 && (size_t)position <= apri.count)
        apri.head = (size_t)position;
}

void ms_model_extr_reset(void)
{
    stream_clear(&extr);
}

int ms_model_extr_count(void)
{
    return (int)(extr.count - extr.head);
}

int ms_model_extr_pop(unsigned int *beat)
{
    if (extr.head >= extr.count)
        return 0;
    beat[0] = extr.beat[extr.head].lo;
    beat[1] = extr.beat[extr.head].hi;
    beat[2] = (unsigned int)extr.beat[extr.head].last;
    extr.head++;
    return 1;
}

/* ==========================================================================
 * Job state
 * ========================================================================== */
#define MAX_ERR_BURSTS 4096

static int iterative;
static int job_layers = MS_JOB_LAYERS;
static int job_ports = MS_JOB_PORTS;
static unsigned int last_rec[8];
static int last_fail_tile = -1;
static uint64_t err_addr[MAX_ERR_BURSTS];
static int err_resp[MAX_ERR_BURSTS];
static int err_count;

/* Clip and miss counts of every vector of the last job, -1 when not run */
static signed char vec_clipped[MS_MAX_RB * MS_TILE_VECTORS];
static signed char vec_missing[MS_MAX_RB * MS_TILE_VECTORS];

void ms_model_set_build(int it)
{
    iterative = it != 0;
}

int ms_model_set_job_limits(int layers, int ports)
{
    if (layers < 1 || layers > MS_MAX_LAYERS || ports < 1 ||
        ports > MS_MAX_PORTS)
        return 0;
    job_layers = layers;
    job_ports = ports;
    return 1;
}

void ms_model_job_record(unsigned int *rec)
{
    memcpy(rec, last_rec, sizeof(last_rec));
}

int ms_model_job_vector_counts(int tile, int vector, int *clipped, int *missing)
{
    int v = MS_TILE_VECTORS * tile + vector;
    if (tile < 0 || tile >= MS_MAX_RB || vector < 0 || vector >= MS_TILE_VECTORS ||
        vec_clipped[v] < 0)
        return 0;
    *clipped = vec_clipped[v];
    *missing = vec_missing[v];
    return 1;
}

int ms_model_job_fail_tile(void)
{
    return last_fail_tile;
}

int ms_model_job_err_count(void)
{
    return err_count;
}

void ms_model_job_err_burst(int i, uint64_t *addr, int *resp)
{
    if (i < 0 || i >= err_count) {
        *addr = 0;
        *resp = 0;
        return;
    }
    *addr = err_addr[i];
    *resp = err_resp[i];
}

typedef struct {
    uint32_t w[16];
    int rb_start, rb_count, n, m, mod, clip;
    int irq, fence, spill, reload, apriori, stream, permute;
    int span[MS_MAX_LEVELS];
    uint64_t y_base, llr_base, h_base, noise_base, ctx_base;
    uint64_t y_pitch, llr_pitch;
    int pam, qb;
} desc_t;

static const int span_word[4] = {2, 3, 14, 15};

static void parse_desc(desc_t *d)
{
    int l;
    d->rb_start = d->w[0] & 0x1FF;
    d->rb_count = (d->w[0] >> 16) & 0x1FF;
    d->n = d->w[1] & 15;
    d->m = ((d->w[1] >> 4) & 15) | (((d->w[1] >> 10) & 1) << 4);
    d->mod = (d->w[1] >> 8) & 3;
    d->clip = (d->w[1] >> 16) & 0xFF;
    d->irq = (d->w[1] >> 24) & 1;
    d->fence = (d->w[1] >> 25) & 1;
    d->spill = (d->w[1] >> 26) & 1;
    d->reload = (d->w[1] >> 27) & 1;
    d->apriori = (d->w[1] >> 28) & 1;
    d->stream = (d->w[1] >> 29) & 1;
    d->permute = (d->w[1] >> 30) & 1;
    for (l = 0; l < MS_MAX_LEVELS; l++)
        d->span[l] = (d->w[span_word[l / 4]] >> (8 * (l % 4))) & 0xFF;
    d->y_base = d->w[5] | ((uint64_t)(d->w[10] & 0xFF) << 32);
    d->llr_base = d->w[6] | ((uint64_t)((d->w[10] >> 8) & 0xFF) << 32);
    d->h_base = d->w[7] | ((uint64_t)((d->w[10] >> 16) & 0xFF) << 32);
    d->noise_base = d->w[8] | ((uint64_t)((d->w[10] >> 24) & 0xFF) << 32);
    d->ctx_base = d->w[9] | ((uint64_t)(d->w[11] & 0xFF) << 32);
    d->y_pitch = d->w[12];
    d->llr_pitch = d->w[13];
    d->pam = ms_pam_of(d->mod);
    d->qb = 2 * (d->mod + 1);
}

static int desc_valid(const desc_t *d, int ring)
{
    if (d->n < 1 || d->n > job_layers || d->m < d->n || d->m > job_ports)
        return 0;
    if (d->rb_count == 0 || d->rb_start + d->rb_count > MS_MAX_RB)
        return 0;
    if (d->clip < 1 || d->clip > 127)
        return 0;
    if (ms_leaves_core(d->n, d->mod, d->span) < 0)
        return 0;
    if ((d->y_base | d->h_base | d->llr_base | d->noise_base | d->y_pitch |
         d->llr_pitch) & 3)
        return 0;
    if ((d->spill || d->reload) && (d->ctx_base & 63))
        return 0;
    if (d->spill && d->reload)
        return 0;
    if (!iterative && (d->spill || d->reload || d->apriori || d->stream))
        return 0;
    if ((d->apriori || d->stream) && ring != 0)
        return 0;
    if (d->permute && (d->spill || d->reload))
        return 0;
    if (d->permute && (d->n > MS_PERM_LAYERS || d->m > MS_PERM_PORTS))
        return 0;
    if (d->permute && ms_model_leaves_permute(d->n, d->mod, d->span) < 0)
        return 0;
    return 1;
}

/* ==========================================================================
 * Reads of a tile and their error bursts
 * ========================================================================== */

/* Bursts of one run, cut at 16 beats and 4 KB; returns the first error */
static int run_errors(uint64_t addr, uint64_t len, uint64_t *first_addr,
                      int *first_resp)
{
    uint64_t beat = addr & ~(uint64_t)31;
    uint64_t end = (addr + len + 31) & ~(uint64_t)31;
    int found = 0;

    while (beat < end) {
        uint64_t page_end = (beat | 4095) + 1;
        uint64_t stop = beat + 16 * 32;
        uint64_t b;
        int resp = 0;
        if (stop > page_end)
            stop = page_end;
        if (stop > end)
            stop = end;
        for (b = beat; b < stop && !resp; b += 32)
            resp = beat_resp(b);
        if (resp) {
            if (err_count < MAX_ERR_BURSTS) {
                err_addr[err_count] = beat;
                err_resp[err_count] = resp;
                err_count++;
            }
            if (!found) {
                *first_addr = beat;
                *first_resp = resp;
            }
            found = 1;
        }
        beat = stop;
    }
    return found;
}

static void note_run(uint64_t addr, uint64_t len, int *bad, uint64_t *first,
                     int *resp)
{
    uint64_t a = 0;
    int r = 0;

    if (run_errors(addr, len, &a, &r) && !*bad) {
        *bad = 1;
        *first = a;
        *resp = r;
    }
}

/* Channel reads first, then the vector reads in symbol order */
static int tile_errors(const desc_t *d, int j, uint64_t *addr, int *resp)
{
    int bad = 0;
    int t;

    *addr = 0;
    *resp = 0;
    if (d->reload) {
        int tile, yrec;
        ms_context_layout(d->n, &tile, &yrec, NULL);
        note_run(d->ctx_base + (uint64_t)tile * j, (uint64_t)yrec, &bad, addr,
                 resp);
        note_run(d->ctx_base + (uint64_t)tile * j + yrec,
                 (uint64_t)(tile - yrec), &bad, addr, resp);
        return bad;
    }

    note_run(d->h_base + 48ull * j * d->m * d->n, 48ull * d->m * d->n, &bad,
             addr, resp);
    note_run(d->noise_base + 4ull * j, 4, &bad, addr, resp);
    for (t = 0; t < MS_SYMBOLS; t++)
        note_run(d->y_base + d->y_pitch * t + 48ull * j * d->m, 48ull * d->m,
                 &bad, addr, resp);
    return bad;
}

/* ==========================================================================
 * A-priori frames
 * ========================================================================== */
enum { FRAME_OK, FRAME_SHORT, FRAME_LONG, FRAME_DRY };

/* Takes one frame; bytes receives the LLRs, complete the bytes received */
static int take_frame(int beats, int8_t *bytes, int *complete)
{
    int i;
    int k;

    memset(bytes, 0, (size_t)beats * 8);
    *complete = 0;
    for (i = 0; i < beats; i++) {
        beat_t b;
        if (apri.head >= apri.count)
            return FRAME_DRY;
        b = apri.beat[apri.head++];
        for (k = 0; k < 4; k++) {
            bytes[8 * i + k] = (int8_t)((b.lo >> (8 * k)) & 0xFF);
            bytes[8 * i + 4 + k] = (int8_t)((b.hi >> (8 * k)) & 0xFF);
        }
        *complete = 8 * (i + 1);
        if (b.last && i < beats - 1)
            return FRAME_SHORT;
        if (i == beats - 1 && !b.last) {
            for (;;) {
                if (apri.head >= apri.count)
                    return FRAME_DRY;
                if (apri.beat[apri.head++].last)
                    return FRAME_LONG;
            }
        }
    }
    return FRAME_OK;
}

static void send_frame(const int8_t *bytes, int beats)
{
    int i;
    int k;

    for (i = 0; i < beats; i++) {
        uint32_t lo = 0;
        uint32_t hi = 0;
        for (k = 0; k < 4; k++) {
            lo |= (uint32_t)(uint8_t)bytes[8 * i + k] << (8 * k);
            hi |= (uint32_t)(uint8_t)bytes[8 * i + 4 + k] << (8 * k);
        }
        stream_push(&extr, lo, hi, i == beats - 1);
    }
}

/* ==========================================================================
 * One tile
 * ========================================================================== */
typedef struct {
    unsigned int vectors;
    unsigned int clipped;
    unsigned int missing;
} stats_t;

/* Runs vectors 0 to last - 1 of tile j; frame holds stream LLRs */
static void run_tile(const desc_t *d, int j, int last, const int8_t *apri_llr,
                     int8_t *extr_llr, int check_dup, stats_t *st)
{
    /* Kept off the stack, since a tile's decompositions take about 100 KB */
    static ms_rrec_t rrec[MS_SUBCARRIERS][MS_RR_LAYERS];
    static int qh[MS_SUBCARRIERS][MS_RR_LAYERS][2 * MS_MAX_LAYERS *
                                                 MS_MAX_PORTS];
    static int x[MS_MAX_LEVELS * MS_LEAVES * MS_RR_LAYERS];
    unsigned int words[MS_RR8_WORDS];
    int passes = d->permute ? d->n : 1;
    int nq = d->n * d->qb;
    int rwords = ms_record_words(d->n);
    int tile_bytes, yrec, ywords;
    uint64_t tile_base;
    int sc, t, i, k, b, p;

    ms_context_layout(d->n, &tile_bytes, &yrec, &ywords);
    tile_base = d->ctx_base + (uint64_t)tile_bytes * j;

    /* Decompositions */
    for (sc = 0; sc < MS_SUBCARRIERS; sc++) {
        if (d->reload) {
            for (i = 0; i < rwords; i++)
                words[i] = rd32(tile_base + 4ull * rwords * sc + 4 * i);
            ms_record_unpack(d->n, words, &rrec[sc][0]);
        } else {
            int h[2 * MS_MAX_LAYERS * MS_MAX_PORTS];
            uint32_t noise = rd32(d->noise_base + 4ull * j);
            memset(h, 0, sizeof(h));
            for (i = 0; i < d->m * d->n; i++) {
                uint32_t w = rd32(d->h_base +
                                  4ull * ((12ull * j + sc) * d->m * d->n + i));
                h[2 * i] = ms_sext(w, 16);
                h[2 * i + 1] = ms_sext(w >> 16, 16);
            }
            if (d->permute) {
                for (p = 0; p < passes; p++)
                    ms_qr_core(d->n, d->m, d->mod, h, noise, p,
                               &rrec[sc][p], qh[sc][p], NULL);
                ms_permute_check_records(d->n, rrec[sc]);
            } else {
                ms_qr_core(d->n, d->m, d->mod, h, noise, -1, &rrec[sc][0],
                           qh[sc][0], NULL);
            }
        }
    }

    /* Spilled R records */
    if (d->spill)
        for (sc = 0; sc < MS_SUBCARRIERS; sc++) {
            ms_record_pack(d->n, &rrec[sc][0], words);
            for (i = 0; i < rwords; i++)
                wr32(tile_base + 4ull * rwords * sc + 4 * i, words[i]);
        }

    /* Vectors */
    for (i = 0; i < last; i++) {
        int yp[MS_RR_LAYERS][MS_MAX_LEVELS];
        unsigned int dist[MS_LEAVES * MS_RR_LAYERS];
        int ok[MS_LEAVES * MS_RR_LAYERS];
        int identity[MS_MAX_LAYERS] = {0, 1, 2, 3, 4, 5, 6, 7};
        const int *order;
        int la[MS_MAX_LLRS];
        int llr[MS_MAX_LLRS];
        int clipf[MS_MAX_LLRS];
        int missf[MS_MAX_LLRS];
        int seen[MS_MAX_LAYERS];
        int sent = 0;
        unsigned int clipped = st->clipped;
        unsigned int missing = st->missing;
        uint64_t f;

        t = i / MS_SUBCARRIERS;
        sc = i % MS_SUBCARRIERS;
        f = 12ull * j + sc;

        memset(yp, 0, sizeof(yp));
        if (d->reload) {
            for (k = 0; k < ywords; k++)
                yp[0][k] = ms_sext(rd32(tile_base + yrec + 4ull * ywords * i +
                                        4 * k), 20);
        } else {
            int y[2 * MS_MAX_PORTS];
            memset(y, 0, sizeof(y));
            for (k = 0; k < d->m; k++) {
                uint32_t w = rd32(d->y_base + d->y_pitch * t +
                                  4ull * (f * d->m + k));
                y[2 * k] = ms_sext(w, 16);
                y[2 * k + 1] = ms_sext(w >> 16, 16);
            }
            for (p = 0; p < passes; p++)
                ms_rot_core(d->n, d->m, &rrec[sc][p], qh[sc][p], y, yp[p]);
        }

        if (d->spill)
            for (k = 0; k < ywords; k++)
                wr32(tile_base + yrec + 4ull * ywords * i + 4 * k,
                     (uint32_t)yp[0][k]);

        memset(la, 0, sizeof(la));
        if (d->apriori)
            for (k = 0; k < d->n; k++)
                for (b = 0; b < d->qb; b++)
                    la[8 * k + b] = apri_llr[nq * i + d->qb * k + b];

        if (d->permute) {
            for (p = 0; p < passes; p++)
                ms_search_root_core(d->n, d->mod, d->span, &rrec[sc][p],
                                    yp[p], &x[MS_MAX_LEVELS * MS_LEAVES * p],
                                    &dist[MS_LEAVES * p], &ok[MS_LEAVES * p]);
            ms_llr_permute_core(d->n, d->mod, d->clip, rrec[sc], x, dist, ok,
                                la, llr, clipf, missf);
            ms_permute_check_missing(d->n, d->mod, missf);
            order = identity;
        } else {
            ms_search_core(d->n, d->mod, d->span, &rrec[sc][0], yp[0], x,
                           dist, ok);
            ms_llr_core(d->n, d->mod, d->clip, &rrec[sc][0], x, dist, ok, la,
                        llr, clipf, missf);
            order = rrec[sc][0].perm;
        }

        /* Out in codeword order */
        memset(seen, 0, sizeof(seen));
        for (k = 0; k < d->n; k++) {
            int layer = order[k];
            if (layer < 0 || layer >= d->n || seen[layer]) {
                ms_model_invariant_fail("job: tile %d vector %d has a bad "
                                        "permutation", j, i);
                continue;
            }
            seen[layer] = 1;
            for (b = 0; b < d->qb; b++) {
                int v = llr[8 * k + b];
                if (d->stream) {
                    extr_llr[nq * i + d->qb * layer + b] = (int8_t)v;
                } else {
                    uint64_t a = d->llr_base + d->llr_pitch * t +
                                 (f * d->n + layer) * d->qb + b;
                    if (job_write(a, v & 0xFF) && check_dup)
                        ms_model_invariant_fail("job: LLR byte at 0x%llx "
                                                "written twice",
                                                (unsigned long long)a);
                }
                sent++;
                st->clipped += (unsigned int)clipf[8 * k + b];
                st->missing += (unsigned int)missf[8 * k + b];
            }
        }
        if (sent != nq)
            ms_model_invariant_fail("job: tile %d vector %d sent %d LLRs, "
                                    "not %d", j, i, sent, nq);
        st->vectors++;
        vec_clipped[MS_TILE_VECTORS * j + i] = (signed char)(st->clipped - clipped);
        vec_missing[MS_TILE_VECTORS * j + i] = (signed char)(st->missing - missing);
    }
}

/* ==========================================================================
 * Job
 * ========================================================================== */
int ms_model_run_job(int ring, int slot, int index, uint64_t desc_addr,
                     uint64_t cmpl_addr)
{
    desc_t d;
    stats_t st;
    int status = 0;
    uint64_t first_addr = 0;
    int first_resp = 0;
    int killed = 0;
    int dry = 0;
    int i, j;

    job_stamp++;
    err_count = 0;
    last_fail_tile = -1;
    memset(last_rec, 0, sizeof(last_rec));
    memset(vec_clipped, -1, sizeof(vec_clipped));
    memset(vec_missing, -1, sizeof(vec_missing));
    memset(&st, 0, sizeof(st));

    /* Descriptor fetch */
    if (beat_resp(desc_addr) || beat_resp(desc_addr + 32))
        return -1;
    memset(&d, 0, sizeof(d));
    for (i = 0; i < 16; i++)
        d.w[i] = rd32(desc_addr + 4 * i);
    parse_desc(&d);

    if (!desc_valid(&d, ring)) {
        status = 1;
    } else {
        int nq = d.n * d.qb;
        int beats = 21 * nq;
        int8_t *apri_llr = (int8_t *)malloc((size_t)beats * 8);
        int8_t *extr_llr = (int8_t *)malloc((size_t)beats * 8);
        uint64_t row = 12ull * d.rb_count * nq;
        int check_dup = d.llr_pitch >= row;

        for (j = 0; j < d.rb_count; j++) {
            uint64_t ea;
            int er;
            int bad = tile_errors(&d, j, &ea, &er);
            int last = MS_TILE_VECTORS;
            int frame = FRAME_OK;

            memset(extr_llr, 0, (size_t)beats * 8);
            if (d.apriori) {
                int complete;
                frame = take_frame(beats, apri_llr, &complete);
                if (frame == FRAME_DRY) {
                    dry = 1;
                    break;
                }
                if (frame == FRAME_SHORT)
                    last = complete / nq;
            }

            if (!killed && bad) {
                killed = 1;
                status = 3;
                first_addr = ea;
                first_resp = er;
                last_fail_tile = j;
            }
            if (!killed) {
                if (frame != FRAME_OK) {
                    killed = 1;
                    status = 5;
                    last_fail_tile = j;
                }
                run_tile(&d, j, last, apri_llr, extr_llr, check_dup, &st);
            }
            if (d.stream)
                send_frame(extr_llr, beats);
        }
        free(apri_llr);
        free(extr_llr);
    }

    if (dry) {
        fprintf(stderr, "ms_model: a-priori stream ran out of beats\n");
        return -2;
    }

    last_rec[0] = d.w[4];
    last_rec[1] = (uint32_t)(status & 0xFF) | ((uint32_t)(ring & 3) << 8) |
                  ((uint32_t)(slot & 3) << 10) |
                  ((uint32_t)(index & 0xFFFF) << 16);
    last_rec[2] = st.vectors;
    last_rec[3] = st.clipped;
    last_rec[4] = st.missing;
    if (status == 3) {
        last_rec[5] = (uint32_t)first_addr;
        last_rec[6] = (uint32_t)((first_addr >> 32) & 0xFF) |
                      ((uint32_t)(first_resp & 3) << 8);
    }
    for (i = 0; i < 8; i++)
        wr32(cmpl_addr + 4 * i, last_rec[i]);

    return status;
}
