#include <openssl/evp.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

static unsigned char *message;
static size_t message_len;
static size_t message_cap;
static unsigned char *output;
static size_t output_len;

void ref_begin(void) { message_len = 0; }

void ref_push(int value) {
  if (message_len == message_cap) {
    message_cap = message_cap ? 2 * message_cap : 4096;
    message = (unsigned char *)realloc(message, message_cap);
    if (!message) abort();
  }
  message[message_len++] = (unsigned char)value;
}

/* Returns 0 on success; the testbench fails the run otherwise. */
int ref_run(int shake256, int out_len) {
  EVP_MD_CTX *ctx = EVP_MD_CTX_new();
  int ok;
  if (!ctx) return 1;
  free(output);
  output_len = (size_t)out_len;
  output = (unsigned char *)malloc(output_len ? output_len : 1);
  if (!output) abort();
  ok = EVP_DigestInit_ex(ctx, shake256 ? EVP_shake256() : EVP_shake128(), NULL) &&
       EVP_DigestUpdate(ctx, message, message_len) &&
       EVP_DigestFinalXOF(ctx, output, output_len);
  EVP_MD_CTX_free(ctx);
  return ok ? 0 : 1;
}

int ref_out(int index) {
  if (index < 0 || (size_t)index >= output_len) return -1;
  return output[index];
}

#ifdef __cplusplus
}
#endif
